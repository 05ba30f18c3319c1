Known issues
============

This is the one list of what does not work yet: features not built, tests
that fail, targets missed and weaknesses found by reasoning or by probes.
Each entry gives its reason. A failing test stays in the suite and is named
in ``dv/tests/known_failing.list`` so that it does not fail ``make test``.

Features not built
------------------

Every feature of the requirements is built. No test fails, so
``dv/tests/known_failing.list`` is empty.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Cross-layer region wait is coarse
     - when a new layer overlaps any region of a layer in flight, its first task waits until every older descriptor has completed. This is safe but costs overlap. It also means that the cases for design review finding 12 (``region_wait_*``) never open the race window, so they could not catch a design that repeated the original fault; the sequencer's unit test ``seq_cross`` checks the wait itself.
   * - 1x1 layers with few input channels
     - the 1x1 INT8 layer with 16 input channels keeps the array busy in 41.2% of cycles (``measure_1x1_c16``), below the 50 to 75% that the pass-versus-drain limit of design review finding 10 allows. No requirement sets a figure for it.
   * - Short passes
     - the sequencer issues a swap step only after the kernel transform reports a full shadow set, and the set refills only after the swap reaches the array, so passes shorter than about 20 steps leave bubbles. F(2x2) and direct batches of 56 to 64 tiles are unaffected; 16-tile FP16 F(4x4) passes take 64 array cycles against about 33 for their weight set, so they are unaffected too (98.3% busy in ``measure_fp16_56x56_f4``).
   * - Post-processing write lanes
     - the post-processing uses two of its four scratchpad write lanes in INT8, so grant stalls are absorbed less well than they could be.
   * - DMA short rows
     - each row costs the realigner one extra cycle and the burst generator one idle cycle, so boxes of short rows run well below the full read bandwidth. Only the long-box figure is measured, and write bandwidth is not measured.
   * - Descriptors in flight
     - the command processor keeps at most 8 handed-over descriptors that have not completed; the next hand-over waits.
   * - Unused shared fields
     - ``dma_task_t.lane_mask`` and ``kreq_t.dw_lane`` have no specified meaning; the DMA and the kernel transform ignore them.
   * - No load lookahead across layers
     - a layer's first band loads only after the previous layer has issued all its tasks, so back-to-back layers leave the array idle at the boundary. No measured case covers this.
   * - Narrow deep INT8 layer
     - the 7x7, 2,048-to-512-channel F(2x2) layer of design review finding 9 keeps the array busy in 14.5% of its 1,836,836 cycles (``measure_int8_7x7_2048_f2`` in ``make perf``). The DMA read engine is the limit: the array spends nearly all its idle cycles waiting for an input load. The streaming order loads the batch's input rows again for every output block, and each 7-pixel input row is an AXI burst of 2 or 3 beats, so about 127,000 of the layer's 145,553 read bursts are such rows. Each burst holds one of the 16 read slots for the 150-cycle read latency, so the slots and not the bytes set the pace, and an output block takes about 28,300 cycles against 4,096 of compute. The case's chunks of 227 and 29 input blocks add a second loss, because the next output block's weight load waits for its half while the array computes the large chunk (chunks of 128 give 16.2%). The weights alone allow 71.1% busy at the memory model's 80% read ready, and the streaming order's input reload at full bursts allows 42.3%. Reading the rows of a short box as longer bursts, with the gaps dropped by the realigner, would remove most of the bursts. No requirement sets a figure.
   * - First F(4x4) tile of a pass
     - it reads 36 scratchpad words, which fit the four cycles of an FP16 step only at a row pitch of 4 modulo 16 with every request granted. Other pitches, or grants lost to the DMA, stall the array. FP16 stride-2 direct windows put 16 words on 8 banks and need two of the step's four cycles.
   * - Late weight requests in FP16
     - the kernel transform's worst case of 43 cycles from swap to full set assumes that the sequencer queues the next request as soon as a staging slot frees. A request that arrives only at the swap would need about 60 cycles, close to the 64 cycles of a 16-tile F(4x4) pass. This is not checked at the top level.
   * - Format change spacing at the top level
     - the accumulator needs an INT8 step to arrive at least 7 cycles after the last FP16 step. The accumulator's bench checks that spacing (``acc_fp_mixed_tight``). At the top level the closest format changes are those of the ``*_tight`` cases, with 17 to 22 idle array cycles between the layers, because the sequencer's flush empties the array first. No top-level case reaches the 7-cycle spacing itself.

Synthesis and layout
--------------------

These runs are outside CI. Slack figures are the synthesis tool's layout
estimates at the slow corner against the 2,500 ps clock.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - Full-size synthesis (``make synth``)
     - misses 400 MHz by 170 ps at the slow corner. Each unit is synthesized apart, because a flat run of the full design did not fit the machine's 24 GiB, and the whole design is timed across the unit borders. The run takes about 5 minutes and 5 GB: 2,528,901 cells and 830,632 um2. The worst paths are inside the post-processing (the beat queue's read select into the lane sums, the FP32 multiplier's first stage) and are about 190 ps harsher there than in the unit's own run. Failing paths across unit borders: input transform ``req_addr_r`` through the scratchpad arbiter and back (-37.1 ps), array ``o_p_step`` and ``o_p_data`` into the accumulator (-28.7 and -13.8 ps), post-processing ``o_job_done`` into the sequencer (-11.7 ps), command processor ``o_apb_prdata`` to the port (-7.5 ps), ``o_drop_idx`` into the DMA (-5.1 ps) and ``o_fetch_addr`` (-1.5 ps). One round of fixes (post-processing zero-point operands and lane multipliers, the AXI W channel from a register) took the whole design from -177 to -170 ps. No clock was relaxed and no exception added.
   * - Per unit in the full-size run
     - cells, area in um2 and worst slack in ps: cmd 6,301, 893, -1.5; dma 68,657, 13,772, +10.2; spad 67,963, 451,574, +3.6; seq 46,463, 6,644, +0.3; itx 190,440, 25,996, -37.1; ktx 311,856, 41,678, +2.9; mac 993,870, 133,873, -28.7; acc 411,938, 94,024, +26.5; vpu 431,411, 62,177, -11.7.
   * - Unit synthesis (``make synth-units``)
     - each unit alone has positive slack: seq 6.7 ps, itx 5.0 ps, ktx 24.5 ps, mac 13.5 ps, acc 16.3 ps, vpu 8.9 ps, and the FP library's adder 21.6 ps, multiplier 2.7 ps and rounding stage 13.0 ps. These margins are thin and listed so that later changes watch them; the synthesis tool spends spare time on area, so its slack is always near zero.
   * - Layout (``make pnr``)
     - cmd, itx, seq, ktx, mac and acc route with no router DRC violation and positive setup and hold slack at both corners. The accumulator (422,049 cells after synthesis, 160 macros, 51% utilization at the finish) has setup 80.9 ps and hold 7.4 ps at the slow corner, setup 893.6 ps and hold 5.6 ps at the fast corner, after 26 minutes and 7.2 GB, and ``make equiv`` proves its routed netlist equal to the RTL. The MAC array was not laid out whole: scaled from the accumulator it would take about an hour and 16 GB, and the module has no parameter for a smaller array, so one position group (``pnp_mac_group``, one of 16, 61,558 cells) was laid out instead and passes (setup 246.9 ps and hold 27.9 ps at the slow corner, 1,333.5 ps and 14.0 ps at the fast corner) with its equivalence proved. Alone, the group gives its control inputs the ordinary port budget, so the nets that fan out from the array's control to all 16 groups are not timed by that layout. The itx and ktx layouts predate the FP16 datapath and were not rerun. dma ends with about 1,140 router DRC violations, nearly all on M4 in front of the pin edges of four of its 13 register-file macros, where an M5 power-strap pair of the core grid runs 0.3 to 2 um from the pins; a larger macro halo (5 um) did not help, because the straps cross it. spad stops at global route with congestion (288 macros at 45% utilization). vpu was not laid out, and the design was not laid out whole.
   * - Netlist simulation
     - ``make gls`` runs the netlist of ``make synth`` from X: with reset held for one edge, every control output is known in the 1,000 cycles after it, and ``direct3x3_s1_pad1`` passes on the netlist in about two minutes. Only that one top-level case runs, and cell timing is not simulated. Synthesis turns about 2,000 register bits into constants because their value can never change, and for a bit without a reset it takes that constant as the power-up value, so those bits never start from X in the netlist run.
   * - Macro timing
     - the macros' Liberty files have one corner, so the same macro timing serves both corners.

Verification limits
-------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Layer-shaped proofs are bounded
     - the scoreboard module's ownership and progress properties are proved unbounded by k-induction under free inputs (``seq_sb``). The older layer-shaped proofs, which start from two fixed INT8 layers and run 20 to 24 cycles, are kept and stay bounded.
   * - Waived mutants
     - M21 (reset value of the post-processing's context claim) survives every test and is waived as equivalent: the invariant that makes it so is proved by k-induction, but the outputs of the design and the mutant are compared only to depth 12 (``make mutant-proofs``). M35 changes a first value that every branch of the following case overwrites; a proof shows that both versions of the function return the same result for every input. The twelve rows drawn over the FP16 lines fell in the accumulator, the input transform and the FP library only.
   * - Mutant killed by an assertion
     - M18 (reset value of an accumulator pipeline flag) writes stale data into a row that every accumulation overwrites before reading it. Only the accumulator's row-hazard assertion sees it.
   * - Two-state reads out of range
     - the simulator's two-state mode wraps a read outside an unpacked array to a valid entry instead of X, so such faults are seen only by the four-state tests (``itx_four_state``).
   * - Coverage counting
     - hits made while reset is asserted count. Verilator counts no continuous assignment as a line, and never counts a branch whose body is a ``return`` inside a function, whatever calls the function, so 12 branch points of ``pnp_itx_fetch``, ``pnp_seq_comp``, ``pnp_vpu_lane`` and ``pnp_vpu_pool`` show as missed although the cases take them. ``pnp_ktx_csa.sv`` line 43 tests a parameter that is true in every instance.
   * - Tiler wait for the compute queue
     - no case makes the tiler wait in T_STASK (``pnp_seq_tiler.sv``), because in the streaming order the compute queue never fills. A streaming case in which compute falls behind the loads would reach it.
   * - Accuracy from RTL runs
     - the testbench has no memory dump, so the RTL figure of ``make accuracy`` reads the output bytes of top-level runs that passed the bit-exact check against the model. A run that fails gives no figure and fails the target.
   * - Cases the script cannot target
     - the same-cycle APB and hardware updates, abort in the completion cycle and PROD_IDX written during an abort are checked in the command processor's unit bench only; no top-level script can time them.
