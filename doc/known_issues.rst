Known issues
============

This is the one list of what does not work yet: features not built, tests
that fail, targets missed and weaknesses found by reasoning or by probes.
Each entry gives its reason. A failing test stays in the suite and is named
in ``dv/tests/known_failing.list`` so that it does not fail ``make test``.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - FP16 datapath
     - FP16 direct and Winograd layers, FP32 accumulation, the FP16 post-processing and output are specified in the interface specification but not built. The input transform, kernel transform, array, accumulator and post-processing fire an assertion on an FP16 step or job. The descriptor checks accept FP16 descriptors, and the layer's results are undefined.
   * - F(4x4,3x3)
     - specified, not built (FP16 only). The sequencer issues its passes; the datapath units do not compute it.
   * - Design review findings 1, 2, 3, 9, 11 and 16
     - their tests need the FP16 path or F(4x4) and are not written yet.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Cross-layer region wait is coarse
     - when a new layer overlaps any region of a layer in flight, its first task waits until every older descriptor has completed. This is safe but costs overlap. It also means that the cases for design review finding 12 (``region_wait_*``) never open the race window, so they could not catch a design that repeated the original fault; the sequencer's unit test ``seq_cross`` checks the wait itself.
   * - Depthwise layers with STREAM set
     - the specification says depthwise layers ignore STREAM; the sequencer instead runs them in the streaming order with one chunk per output block. Outputs are the same, but the region shapes of checks 10 to 12 differ, so a descriptor near a fit limit can be judged differently from the specification.
   * - 1x1 layers with few input channels
     - the 1x1 INT8 layer with 16 input channels keeps the array busy in 41.2% of cycles (``measure_1x1_c16``), below the 50 to 75% that the pass-versus-drain limit of design review finding 10 allows. No requirement sets a figure for it.
   * - Short passes
     - the sequencer issues a swap step only after the kernel transform reports a full shadow set, and the set refills only after the swap reaches the array, so passes shorter than about 20 steps leave bubbles. F(2x2) and direct batches of 56 to 64 tiles are unaffected; 16-tile F(4x4) batches will be.
   * - Post-processing write lanes
     - the post-processing uses two of its four scratchpad write lanes in INT8, so grant stalls are absorbed less well than they could be.
   * - Input-transform waits
     - the input transform wins bank ties and has no wait bound of its own; only the other requesters are bounded (19 cycles).
   * - DMA short rows
     - each row costs the realigner one extra cycle and the burst generator one idle cycle, so boxes of short rows run well below the full read bandwidth. Only the long-box figure is measured, and write bandwidth is not measured.
   * - Descriptors in flight
     - the command processor keeps at most 8 handed-over descriptors that have not completed; the next hand-over waits.
   * - Unused shared fields
     - ``dma_task_t.lane_mask`` and ``kreq_t.dw_lane`` have no specified meaning; the DMA and the kernel transform ignore them.
   * - No load lookahead across layers
     - a layer's first band loads only after the previous layer has issued all its tasks, so back-to-back layers leave the array idle at the boundary. No measured case covers this.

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
     - not run since the last fix. The first attempt found the accumulator's row queue and the post-processing's output and beat queues to be arrays over 4,096 bits outside the RAM wrappers, and an accumulator path 91.6 ps short (``t2_step_r`` to ``t3_sum_r``). The second attempt keeps those queues in registers and takes the write-or-add choice one stage earlier: the accumulator alone now has 24.9 ps of slack and the post-processing 0.8 ps, both at the normal memory limit. An exploratory top run before the fix reached 1,132,020 cells and 648,274 um2 and was stopped by the machine's memory limit before its reports.
   * - Unit synthesis (``make synth-units``)
     - cmd 14.7 ps, dma 5.0 ps, spad 511 ps, seq 11.1 ps, itx 102 ps, ktx 120 ps, mac 10.7 ps, acc 24.9 ps, vpu 0.8 ps of slack (each unit run alone). The post-processing's worst path runs from the output zero point through a 33-bit add and the saturation; its margin is too thin to survive layout. Margins under 15 ps are listed so that later changes watch them.
   * - Layout (``make pnr``)
     - itx, seq, ktx and mac route with no router DRC violation and positive setup and hold slack at both corners, and their routed netlists are proved equal to the RTL (``make equiv``). cmd fails hold at the fast corner by 75.9 ps on output ports, because one virtual-clock latency serves both corners. dma ends with 219 to 616 router DRC violations near its top edge, cause not found. spad stops at global route with congestion (288 macros at 45% utilization). acc and vpu were not laid out, and the design was not laid out whole.
   * - Netlist simulation
     - the synthesized netlist has not run a top-level test, and the check that it leaves reset with every control output known, starting from X, has not been run.
   * - Macro timing
     - the macros' Liberty files have one corner, so the same macro timing serves both corners.

Verification limits
-------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Scoreboard proofs are bounded
     - the scoreboard proofs of ``make formal`` start from states taken from two fixed INT8 layers (F(2x2) with residual, direct streaming) and run 20 to 24 cycles. They cover no FP16 or F(4x4) layer, no other shape and no error drop other than an invalid descriptor. The command processor's ordering proofs close by k-induction. An unbounded scoreboard proof would need the scoreboard split into its own module.
   * - Waived mutant
     - M21 (reset value of the post-processing's context claim) survives every test and is waived as equivalent: the invariant that makes it so is proved by k-induction, but the outputs of the design and the mutant are compared only to depth 12 (``make mutant-proofs``).
   * - Mutant killed by an assertion
     - M18 (reset value of an accumulator pipeline flag) writes stale data into a row that every accumulation overwrites before reading it. Only the accumulator's row-hazard assertion sees it.
   * - Two-state reads out of range
     - the simulator's two-state mode wraps a read outside an unpacked array to a valid entry instead of X, so such faults are seen only by the four-state tests (``itx_four_state``).
   * - Coverage counting
     - hits made while reset is asserted count, and Verilator counts neither continuous assignments as lines nor the case arms of a function called from a continuous assignment (``subs_of`` in the compute sequencer shows three arms as missed although every layer runs them). The three FP16 cover points are waived until the FP16 datapath exists.
   * - Cases the script cannot target
     - the same-cycle APB and hardware updates, abort in the completion cycle and PROD_IDX written during an abort are checked in the command processor's unit bench only; no top-level script can time them.
