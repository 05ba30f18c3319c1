Known issues
============

This is the one list of what does not work yet: features not built, tests
that fail, targets missed and weaknesses found by reasoning or by probes.
Each entry gives its reason. A failing test stays in the suite and is named
in ``dv/tests/known_failing.list`` so that it does not fail ``make test``.

Features not built
------------------

Every feature of the requirements is built.

Failing tests
-------------

No test fails, so ``dv/tests/known_failing.list`` is empty.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Sparse correction term
     - the post-processing holds four times the correction term of a sparse job in 35 signed bits, which the specification's bound of 2^23 on the weight sum of position (1, 1) keeps below 2^34. A weight sum beyond that bound, which no legal set gives, would wrap the term instead of saturating step 3. The testbench drives weight sums up to that bound only.
   * - CI time on two processors
     - a run of ``.ci/run`` under ``taskset -c 0,1``, on a clean clone with an empty environment, took 4,637 s with 8,918 s of processor time (1,076 passed, 0 failed), inside CI's two hours (7,200 s) and the project's aim of 6,000 s. It ran the RTL of the final accumulator and every case but the two of ``acc_fp_window``, which take 4 s of processor time each. Other jobs used the machine's other six processors meanwhile, so the highest load average that it sampled (8.11) is the machine's. The run of the final RTL and tests alone on 8 processors took 1,772 s with 11,726 s of processor time, just inside the project's aim of 12,000 s. Both runs used about twice the processor time of an earlier run on this machine with nearly the same tests, in every step, unchanged proofs included, so the machine ran slower on that day. What takes the time is mostly the 93 top-level cases with a cycle budget of 150,000 cycles or more, which run on the simulator's own command, then coverage, formal and mutants. Each new feature adds cases, so the margin under two hours on 2 processors is thin.
   * - Stride-2 F(2x2) at other IN row pitches
     - the phase rows of an INT8 step fall in distinct banks only at an IN row pitch of 2 modulo 16 words. At 4 modulo 16, the pitch that suits the other modes, the 112x112x64-to-64 INT8 layer with PAD keeps the array busy in 50.00% of cycles from first to last tile (92,416 of 184,831) and takes 197,790 cycles, 1.263 times direct stride 2, against 98.31% and 0.683 times at 2 modulo 16 (``make perf``, ``measure_112x112_stride2_f2_pitch4`` and ``measure_112x112_stride2_f2``). Give a stride-2 F(2x2) layer an IN row pitch of 2 modulo 16 where its regions allow it.
   * - Stride-2 F(2x2) with a 7x7 output
     - the 14x14x512-to-7x7x512 INT8 layer has passes of 9 tiles against a 16-cycle weight-set fill, so it runs at the pace of its weight sets, as the specification states. ``make perf-deep`` measures 420,943 cycles with the array busy in 36.00% of cycles from first to last tile (147,456 of 409,584), against 488,032 cycles and 54.43% in direct stride 2, so on this layer stride-2 F(2x2) still takes 0.863 times the cycles of direct stride 2. No requirement sets a figure for it.
   * - Cross-layer region wait is coarse
     - when a new layer overlaps any region of a layer in flight, its first task waits until that layer has completed, and with it every older layer, because layers leave the sequencer's table in ring order. This is safe but costs overlap. It also means that the cases for design review finding 12 (``region_wait_*``) never open the race window, so they could not catch a design that repeated the original fault. The sequencer's unit test ``seq_cross`` checks the wait itself.
   * - 1x1 layers with few input channels
     - the 1x1 INT8 layer with 16 input channels keeps the array busy in 41.38% of cycles from first to last tile (8,064 of 19,489 in ``measure_1x1_c16`` of ``make test``, seed 1), below the 50 to 75% that the pass-versus-drain limit of design review finding 10 allows. No requirement sets a figure for it.
   * - Short passes
     - the sequencer issues a swap step only after the kernel transform reports a full shadow set, and the set refills only after the swap reaches the array, so passes shorter than about 25 steps leave bubbles (a 16-step INT8 pass is followed by 9 idle cycles). F(2x2) and direct batches of 56 to 64 tiles are unaffected; 16-tile FP16 F(4x4) passes take 64 array cycles against 32 for their weight set when its request is taken before the swap (see Late weight requests in FP16). ``measure_fp16_56x56_f4`` has 14-tile batches (56-pixel rows), so its passes are 56 busy cycles long. Its sets are full at most 32 cycles after the swap, yet the array idles for one cycle after every pass (2,687 cycles, 98.25% busy in ``make perf``), after the next set is already full.
   * - SPARSE with short tile rows
     - a sparse set fills in 26 cycles and reaches the array about 34 cycles after the swap before it, so passes of fewer tiles leave the array waiting (design review finding P4). The 56x56x64-to-64 SPARSE layer with BAND_ROWS 1 has 28-tile passes and keeps the array busy in 82.65% of cycles from first to last tile (25,088 of 30,355), 0.603 times the cycles of the dense layer, against 99.50% and 0.571 with BAND_ROWS 2 (``make perf``, ``perf-sparse``). The specification tells software to choose an even BAND_ROWS where tile rows are short.
   * - SPARSE at other IN plane pitches
     - the two planes of a sparse step fall in distinct banks at an IN plane pitch of 2 modulo 4 words (with a row pitch of 4 modulo 16). At 0 modulo 4 the 56x56x64-to-64 SPARSE layer keeps the array busy in 50.00% of cycles (25,088 of 50,175) and takes 1.011 times the cycles of the dense layer (``make perf``, ``perf-sparse``).
   * - SPARSE operand registers
     - the array picks a cell's block ahead of its operand register, so the INT8 operand registers are per cell, 12,288 flops, where the dense array had 3,072 per-lane registers, and the select bits add 2,048 more. Keeping per-lane registers for both blocks and putting the choice in front of each multiplier would cost 1,536 flops, with the multiplexer on the multiplier's path. It was not built or timed.
   * - Addresses past 2^40
     - the interface specification gives 40-bit addresses and 32-bit pitches of any value, but does not say what happens when ``ADDR + cb*PLANE_PITCH + y*ROW_PITCH`` passes 2^40 - 1, which legal fields allow (ADDR 0xFF_0000_0000 with 1,024 channel blocks and a plane pitch of 0xFFFF_FFFF). The DMA forms every address modulo 2^40, and so does the DMA bench's model, so such a tensor wraps to the bottom of the address space. No top-level case reaches it.
   * - Overlapping pitches
     - the interface specification allows any memory pitch, 0 included, so rows and channel blocks of an input or residual may interleave or overlap. No case reads such a tensor from memory or the scratchpad, because the case generator writes each input tensor from an array, which overlapping rows would not match.
   * - Post-processing write lanes
     - the post-processing uses two of its four scratchpad write lanes in INT8, so grant stalls are absorbed less well than they could be.
   * - DMA short rows
     - a box of 7-pixel INT8 rows (a 7x7 image of 256 channel blocks with one pad pixel at each side) is read in 209 shared bursts but reaches only 42.5% of the read bandwidth at 150-cycle latency and 42.0% at 200 (``make dma-bw``). The realigner is the limit: each row of 10 pixels writes 5 scratchpad words in 3 chunks, one chunk a cycle, pad rows included. Write bandwidth is not measured.
   * - Compiled form of the simulator
     - unit bench cases and the shorter top-level cases run the simulator's compiled form (the README, CI, Slots). It starts every variable of the testbench from a random two-state value, not only the design's, and it stops a case at its first ``$error`` or failed assertion, so a failing case's log ends there. Mutant row M11 (``rtl/pnp_ktx.sv`` line 140, a part select that reaches three bits past the end of ``tag_valid_r``) survives every ``ktx`` case under the compiled form, while the simulator's own command kills it through the assertion ``a_read_return``. The two forms therefore read that select differently. ``make mutants`` runs the simulator's own command for that reason. By the standard's rule that bits past the end of a vector read as unknown, and because the assignment drops them, the mutant computes the same value as the line it replaces. It was not proved equivalent.
   * - Descriptors in flight
     - the command processor keeps at most 8 handed-over descriptors that have not completed, but the sequencer takes at most 4 started layers and holds one more, so at most 5 descriptors are in flight and the next hand-over waits.
   * - No load lookahead across layers
     - a layer's first band loads only after the previous layer has issued all its tasks, so back-to-back layers leave the array idle at the boundary. No measured case covers this.
   * - Narrow deep INT8 layer
     - the 7x7, 2,048-to-512-channel F(2x2) layer of design review finding 9 streams, because one output block's weights (147,456 bytes) do not fit half the weight buffer. With KEEP set, ``make perf-deep`` measures 61.29% array busy (262,144 of 427,696 cycles), reading 1.00 times the least bytes that the layer needs, so the input is read once. The weight reads alone allow 71.1% busy at the memory model's 80% read ready (18 beats of weights for each 16-step pass). The aim of coming within 10% of that bound, at least 64.0%, is not met (the figure is 86.2% of the bound, 9.8 points below it): the short passes of 7x7 layers (see below) limit the layer to 64%, and the remaining 2.7 points were not traced. ``measure_int8_7x7_2048_f2`` in ``make perf`` runs the same layer with KEEP clear, so each chunk loads its input rows again for every output block: it reads 1.80 times the bytes of the kept run and is busy in 29.70% of 892,228 cycles. The read slots no longer set its pace, but the realigner, which writes the weights as well, needs by count 7,680 chunk cycles for an output block's input (2,560 rows of 3 chunks, pad rows included) and 4,608 for its weights, against 4,096 cycles of compute. Earlier RTL measured 14.5% of 1,836,916 cycles and then 22.6% of 1,159,187 on that case. No requirement sets a figure.
   * - KEEP sizes both IN regions
     - with KEEP both IN0 and IN1 must hold IB planes, also in a layer of one band and one strip, which never loads IN1. The 7x7, 2,048-to-512-channel F(2x2) layer (BAND_ROWS 4, IB 256, 10 band input rows) needs 2 x 256 x 10 x IN_RP words, so 102,400 words with an IN row pitch of 20 and the descriptor is invalid with KEEP. With the IN row pitch at its 5 words per row it needs 25,600 words and fits.
   * - Kept input at band boundaries
     - with a kept input, the load of the next band's input is queued only after the tiler has queued every task of the current band, and the tiler runs about six tasks ahead of compute. A band input that takes longer to load than those tasks take to compute leaves the array idle at each band boundary. In ``fp16_f4_late_wset_keep`` (see Late weight requests in FP16) the first weight set of the second band is requested 1,398 cycles after the swap before it and is full 1,458 cycles after it, the longest wait of that case. Layers of one band (such as 7x7 and 14x14 deep layers with BAND_ROWS covering the image) are not affected.
   * - First F(4x4) tile of a pass
     - it reads 36 scratchpad words, which fit the four cycles of an FP16 step only at a row pitch of 4 modulo 16 with every request granted. Other pitches, or grants lost to the DMA, stall the array. FP16 stride-2 direct windows put 16 words on 8 banks and need two of the step's four cycles.
   * - Late weight requests in FP16
     - an FP16 F(4x4) set is full 32 cycles after the swap when its request was taken before the swap, and 60 cycles after a request that arrives at or after the swap. A full set then takes 21 more cycles to reach the array as a swap, so a set that is full later than 43 cycles after the swap before it stalls a 64-cycle pass, and by that count a request taken at the swap costs 17 idle cycles. The interface specification therefore states that a 16-tile pass is long enough to load the next weight set only when its weights are in the weight buffer at least 17 cycles before the swap, which by the count above means a request taken at least 17 cycles before the swap. The top-level testbench's weight-set monitor measures this in two cases of ``make test``, each an FP16 F(4x4) layer of 64x16x32 to 16 channels in two bands, with 16-tile passes, the streaming order with chunks of one input block, and reads of 200-cycle latency with ready low on 20% of cycles. In ``fp16_f4_late_wset`` (KEEP clear) each chunk loads its input rows with its weights, and the first set of each later chunk is requested 122 to 438 cycles after the swap before it. The longest time from a swap to the next full set is 498 cycles, and the array is idle in 8,412 of 14,556 cycles (42.21% busy), 7,823 of them before the next set is full and 589 after. ``fp16_f4_late_wset_keep`` sets KEEP, so a chunk loads only its weights. Apart from the band boundary (see Kept input at band boundaries), its requests come from 149 cycles before to 181 cycles after the swap before them, 9 of them within 17 cycles of it. The array is idle in 4,208 of 10,352 cycles (59.35% busy), 3,686 of them before the next set is full and 522 after. These figures are from seed 1 of both cases, with ``+wset_trace`` for the request times. Both outputs are bit-exact against the model. On ``measure_fp16_56x56_f4`` (``make perf``) every request was taken before its swap and no set took longer than 32 cycles.
   * - Format change spacing at the top level
     - the accumulator needs an INT8 step to arrive at least 7 cycles after the last FP16 step. The accumulator's bench checks that spacing (``acc_fp_mixed_tight``). At the top level the closest format changes are those of the ``*_tight`` cases, with 17 to 22 idle array cycles between the layers, because the sequencer's flush empties the array first. No top-level case reaches the 7-cycle spacing itself.
   * - Post-processing values at layer boundaries
     - the ``pp_*`` cases change FP_LEAKY, FP_RES_SCALE, LEAKY_MULT, LEAKY_SHIFT, RES_MULT and RES_SHIFT at every layer, without fence, and a model check (``test_postprocessing_cases_catch_stale_values``) shows that the first outputs of each directed layer would change if the post-processing kept the values of the layer before. The testbench does not see when the post-processing takes a layer's first output, so how closely two layers meet there is not measured. Only the array's idle gaps were measured (``+mac_gaps=8``, seed 1): 17 to 19 cycles at each boundary that follows a long layer in ``pp_leaky_res_tight``, and gaps of 12 to 365 cycles in ``pp_leaky_res_alternate``, whose small layers wait for their own loads (see No load lookahead across layers).
   * - Short passes on 7x7 layers
     - a 7x7 F(2x2) layer has 16 tiles, so each of its passes is 16 steps long, and the array idles for 9 cycles after every pass while the next weight set fills (see Short passes). This limits such layers to 64% busy, below the 71.1% that their weight reads allow at the memory model's 80% read ready. ``make perf-deep`` measures 61.29% on the 7x7x2,048-to-512 layer with KEEP, and 58.26% on 7x7x512-to-512 in the streaming order with KEEP, both reading their input once per band (1.00 times the least bytes for the second). The 7x7x512 streaming run also idles in 51 longer gaps of 15 to 415 cycles, about one every second output block, 10,562 cycles in all, seen with ``+mac_gaps=12``; their cause was not traced. With ``+mac_gaps=1`` the testbench prints the 9-cycle gaps. Direct 7x7 layers have passes of 7 steps and about 4 idle cycles a pass: 7x7x512-to-512 in direct mode is busy in 63.64% of cycles and 7x7x2,048-to-512 in 63.64%, where their weight reads would allow 100%.
   * - Resident order on narrow deep layers
     - the 7x7x512-to-512 F(2x2) layer fits the resident order in 22 weight groups of 3 output blocks, and each group loads the input band again. It reads 1.32 times its least bytes and keeps the array busy in 48.72% of cycles, against 1.00 times and 58.26% in the streaming order with KEEP (``make perf-deep``). Its 98,980 read beats take at least 123,725 cycles at the memory model's 80% read ready, so the reads alone limit it to 53.0% busy. Software that picks the resident order whenever it fits loses on such layers.
   * - Fenced layer boundary
     - two 14x14x256-to-256 F(2x2) layers chained through the scratchpad leave the array idle for 8,162 cycles between the last step of the first layer and the first step of the second (``make perf-deep``), so the pair is busy in 92.43% of its span while each layer alone is busy in 99.94% and 99.94%. The second layer sets FENCE (the region wait would hold it the same way), so none of its tasks starts before the first layer has stored its last band, and its first weight group of 7 output blocks (129,024 bytes) alone takes about 5,000 cycles to read at 80% read ready.

Synthesis and layout
--------------------

These runs are outside CI, and every figure below is of the current RTL and
constraints. Slack figures of synthesis are its layout estimates at the slow
corner against the 2,500 ps clock.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - Full-size synthesis (``make synth``)
     - meets 400 MHz at the slow corner with 28 ps to spare in the timing of the whole design (``make synth SYN_THREADS=4``: 2,789,344 cells, 868,429 um2). Its worst path lies in the INT8 post-processing lanes' leaky-slope product (``u_vpu/leaky_mult_r[2][1]`` to ``g_pixel[2].g_lane[5].u_lane.lc_hi_low_r[23]``). Per unit (slack against the full period and unused share in ps): cmd +37.6, 78.7; dma +17.5, 41.8; spad +17.5, 35.2; seq +33.0, 19.1; itx +73.0, 128.6; ktx +76.4, 59.2; mac +83.0, 129.7; acc +82.9, 106.6; vpu +18.1, 13.8; and +11.6 ps for the paths of the top. The timing of the whole design names only its worst path. No clock was relaxed and no exception added.
   * - Carry-select sums
     - synthesis builds a wide sum as a ripple chain where the unit's own estimate has time to spare, and the whole-design timing then fails it. Such sums are therefore split by carry select, with both upper halves under ``keep``, at unchanged latency and results, in one adder module (``pnp_csel_add``) with the width and the split point as parameters: the FP16 input transform's column and row sums of B^T d B (reduced to a sum and a carry word first, split at bits 23 and 24), the INT8 post-processing lanes' zero-point, residual and output zero-point adds and the middle and high terms of the requantization product (split at bit 16), the join of the FP32 multipliers' quarter products (a sum and a carry word, split into 24-bit halves), the FP32 adders' aligned sum (split at bit 14), the FP16 kernel transform's quotient and its two rounded sums (split at bit 13), the accumulator's FP32 window sum (25 terms reduced to a sum and a carry word, split at bit 17), the descriptor check's five region extents (reduced to a sum and a carry word, split at bit 17) and the tiler's chunk weight, chunk input and output group address steps (split at bit 20). Each has an assertion against the sum as written.
   * - Post-processing FP16 operands
     - every FP32 multiplier and adder of the FP16 lanes and the FP16 pooling normalizes in one stage and rounds in the next. The scale, the residual scale and the leaky slope are constant for a job, so each lane unpacks and triples them a stage ahead of the value, into registers of its own under ``keep``, and the product stage splits the value, not the operand, into quarters. With the operand recoded in the product stage, one slope net under ``dont_touch`` drove some 24 partial-product gates unbuffered, and the whole-design timing turned the unit's +18.6 ps into -121 ps.
   * - Layout (``make pnr``, ``make equiv``)
     - every unit routes with no router DRC violation and no negative setup or hold slack at either corner, with the minimum and maximum port delays of ``syn/pnp_top.sdc``, and its routed netlist is proved equal to its RTL (see the layout table below).
   * - Netlist simulation
     - ``make gls`` passes on the netlist of the run of ``make synth`` above. From X, with reset held for one edge, 3 of the 9 control outputs are unknown before the first clock edge and every control output is known in the 1,000 cycles after it (``gls_reset``), and ``direct3x3_s1_pad1`` matches its 1,008 expected bytes on the netlist. Only that one top-level case runs, and cell timing is not simulated. Synthesis turns 1,446 register bits into constants because their value can never change, and for a bit without a reset it takes that constant as the power-up value, so those bits never start from X in the netlist run.
   * - Macro timing
     - the macros' Liberty files have one corner, so the same macro timing serves both corners.

The layout table gives the ``make pnr`` and ``make equiv`` run of each unit.
Cells are the standard cells of the routed unit. Slacks are in ps, from the
routed unit timed again at each corner. DRC is the router's count. Layout
time and peak memory cover the layout steps, which ``make pnr`` prints, on a
machine shared with other jobs. Synthesis and the checks come on top.

.. list-table:: Layout of each unit
   :header-rows: 1

   * - Unit
     - Size laid out
     - Cells
     - Macros
     - Utilization
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Equivalence
     - Layout time
     - Peak memory
   * - cmd
     - whole (note 4)
     - 12,245
     - 0
     - 68.9%
     - 569.6
     - 25.9
     - 1,243.0
     - 11.1
     - 0
     - proved
     - 0.3 min
     - 0.4 GB
   * - dma
     - whole (note 1)
     - 111,169
     - 13
     - 51.1%
     - 494.4
     - 27.6
     - 1,055.6
     - 11.6
     - 0
     - proved
     - 1.4 min
     - 1.6 GB
   * - spad
     - a quarter (note 2)
     - 138,570
     - 88
     - 47.0%
     - 62.9
     - 68.9
     - 650.1
     - 16.2
     - 0
     - proved
     - 5.9 min
     - 3.5 GB
   * - seq
     - whole
     - 65,040
     - 0
     - 51.8%
     - 259.1
     - 31.7
     - 831.4
     - 9.1
     - 0
     - proved
     - 1.0 min
     - 1.0 GB
   * - itx
     - whole (note 4)
     - 354,448
     - 0
     - 61.2%
     - 340.2
     - 37.8
     - 1,073.9
     - 11.8
     - 0
     - proved
     - 5.2 min
     - 3.9 GB
   * - ktx
     - whole
     - 460,641
     - 0
     - 51.4%
     - 294.5
     - 20.1
     - 763.0
     - 3.5
     - 0
     - proved
     - 9.8 min
     - 5.8 GB
   * - mac
     - 2 of 16 position groups (note 3)
     - 165,391
     - 0
     - 51.9%
     - 335.0
     - 29.5
     - 1,225.0
     - 11.9
     - 0
     - proved
     - 3.1 min
     - 2.2 GB
   * - acc
     - whole (note 4)
     - 584,839
     - 160
     - 50.1%
     - 140.9
     - 52.8
     - 978.6
     - 14.2
     - 0
     - proved
     - 14.7 min
     - 7.3 GB
   * - vpu
     - whole (note 5)
     - 584,730
     - 0
     - 49.2%
     - 129.3
     - 13.5
     - 892.3
     - 0.9
     - 0
     - proved
     - 7.2 min
     - 6.9 GB

The minimum port delays rest on the port clock that the layout derives from
each unit's own tree (see the constraints). The layout check prints these
figures of the routed unit, in ps at the BC corner: the port clock's early
latency, which launches inputs, against the soonest and latest arrival of
the clock at the unit's registers, and its late latency, which captures
outputs, with the gain of the late latency over the latest arrival and the
gain that the unit's minimum output delays give back.

.. list-table:: Port clock of each routed unit
   :header-rows: 1

   * - Unit
     - Early latency
     - Register arrivals
     - Late latency
     - Gain
     - Given back
   * - cmd
     - 67.8
     - 67.8 to 79.3
     - 131.0
     - 51.7
     - 50
   * - dma
     - 118.2
     - 118.2 to 166.3
     - 262.7
     - 96.4
     - 60
   * - spad
     - 249.0
     - 249.0 to 313.4
     - 494.9
     - 181.5
     - 60
   * - seq
     - 106.4
     - 106.4 to 125.7
     - 195.8
     - 70.1
     - 60
   * - itx
     - 225.5
     - 225.5 to 261.0
     - 416.3
     - 155.3
     - 60
   * - ktx
     - 229.3
     - 229.3 to 281.3
     - 455.9
     - 174.6
     - 60
   * - mac
     - 144.1
     - 144.1 to 179.5
     - 277.4
     - 97.9
     - 60
   * - acc
     - 243.5
     - 243.5 to 310.2
     - 440.3
     - 130.1
     - 120
   * - vpu
     - 249.1
     - 249.1 to 301.9
     - 455.0
     - 153.1
     - 60

Notes on the rows:

1. The DMA's macro placement (``syn/pnp_dma_macros.tcl``) keeps M5 off each
   pin column of its 13 register files, so every pin is entered on M4 from
   outside the macro, because a via from M5 there ends 0.065 um from the
   macro's M4 blockage, which needs 0.072 um. Back-to-back register files
   stand 0.248 um apart, because their M1 to M3 blockages conflict closer.
2. The scratchpad is laid out at a quarter of its size (``LINES`` 1024 and
   ``WBUF_WORDS`` 1024 in ``syn/pnp_spad.mk``, 88 macros in place of 328),
   from the same RTL, constraints and layout settings, because the full size
   does not route. Each bank is 16 macros in 8 rows, so 2,048 read-data pins
   stand on the pin edges of its spine, and each channel between spines meets
   the pin edges of two banks, about twice what the vertical tracks of an
   18 um channel carry. A full-size run stopped in global routing with 9.4%
   of the die over capacity. The reduced layout uses 45% utilization, has the
   clock pin in the middle of the top edge (``syn/pnp_spad_pins.tcl``) and
   repairs hold with a 50 ps margin, because the macros' Liberty gives a
   50 ps hold time and detailed routing takes up to 16 ps of hold slack from
   the register paths into them. ``make equiv`` sets the same parameters on
   the RTL.
3. The MAC array is laid out with 2 of its 16 position groups
   (``POSITION_GROUPS`` in ``syn/pnp_mac.mk``), because the whole array of
   about a million cells is estimated at an hour and 16 GB of layout. The
   array's control still drives two groups placed apart, so its nets to every
   group are buffered, wired and timed, at an eighth of the full load.
   ``make equiv`` sets the same parameter on the RTL. Every unit other than
   the MAC array and the scratchpad is laid out whole.
4. The accumulator and the input transform repair hold with a 20 ps margin
   (``syn/pnp_acc.mk``, ``syn/pnp_itx.mk``), because at 5 ps detailed
   routing left macro write data and outputs up to 5.1 ps short of hold at
   the BC corner. The accumulator's outputs give back 120 ps and the command
   processor's 50 ps (``unit_tree_gain`` in ``syn/pnp_top.sdc``), below the
   gains of 130 to 194 ps and 51.7 to 53.3 ps that their routed trees gave.
   With the 60 ps of the other units, two layouts of the accumulator missed
   hold at the BC corner at drain outputs, by 1.2 ps at a 5 ps margin and by
   33.4 ps at 20 ps, and the command processor's tree gave less than 60 ps.
   The command processor repairs hold once more after its clock tree with a
   higher buffer cap (``syn/pnp_cmd_hold.tcl``), because its some 900
   registered outputs need more hold buffers than the repair's default cap
   of a fifth of its cells.
5. The post-processing is laid out whole. Its RTL has no parameter that sets
   its lane or pixel count (``LANES`` and ``DRAIN_PX`` are constants of the
   shared package), so it has no reduced size from the same RTL.
6. The proofs took under a minute each for the command processor, DMA, scratchpad and sequencer, and 2 to 5 minutes each for the input transform, kernel transform, MAC array, accumulator and post-processing, on a machine shared with other jobs.

The proofs leave the power-up value of every register free. Where the
reference that the checker writes from the RTL holds an X (cmd, seq, itx and
vpu), the proof takes it as any value, so the routed netlist may differ from
the RTL in those bits.

Verification limits
-------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Layer-shaped proofs are bounded
     - the scoreboard module's ownership and progress properties are proved unbounded by k-induction under free inputs (``seq_sb``). The older layer-shaped proofs, which start from three fixed INT8 layers and run 20 to 24 cycles, are kept and stay bounded.
   * - Stride-2 F(2x2) at the top level
     - no stride-2 F(2x2) case in ``make test`` has more than 72 channels (``stride2_resident_c67_72``), so the accumulator bound of 8,192 channels is reached only in the accumulator's own bench and the model. The model check recomputes expected bytes in plain loops only for memory-to-memory layers of at most 60,000 multiply-accumulates, so it recomputes every layer of ``stride2_out_sizes_c16`` but no layer of ``stride2_resident_c67_72``, ``stride2_stream_c52``, ``stride2_stream_keep_strips_c49``, ``stride2_strips_leaky_res_c24``, ``stride2_chain3_spad``, ``fp16_stride2_deep_subnormal_f2``, ``stride2_max_width``, ``stride2_max_height_f2`` or their twins, and not the streaming layer of ``stride2_field_limits``. Their expected bytes rest on the model, and in INT8 also on its stride-2 Winograd matching its direct stride 2. A plain-loop recomputation of each of them, the chain through its scratchpad tensors included, was run once outside the suite and matched. The error cases of stride-2 F(2x2) check the recorded error, the halt, the interrupt and the output of the rerun, but the testbench does not tell bursts apart by descriptor, so it cannot show that the failing and younger layers issue no burst after the error. Whether an error meets the older layer's stores is a matter of timing and is not checked: on a copy of ``stride2_err_input_decerr_f2`` that polls ERR_CODE (seed 1), the error showed while CONS_IDX still read 0. Copies of ``stride2_fence_events_f2`` without FENCE on its second layer, or without the event wait of its fourth, failed their check (seed 1). Its third layer's FENCE cannot fail the case, because software sets that layer's event only after the second layer has completed. The aborted layer's own partial writes are not checked, as in the other abort cases. Four stride-2 reset cases meet write bursts in flight behind 200-cycle write responses. ``stride2_reset_writes_f2`` and ``fp16_stride2_reset_writes_f2`` reset the block and the memory model with six or more write bursts outstanding, ``stride2_abort_reset_writes_f2`` resets them 20 cycles after an abort while the abort still drains, and fails if no write burst is then outstanding, and ``stride2_abort_done_reset_f2`` resets the block alone after ABORT_DONE. Each reads every register at its reset value after the reset and checks the rerun's output byte for byte. They do not read STATUS.ABORTING before a reset during an abort, because the model completes an abort at once, and they do not show whether a write burst was part way through its data beats at the reset. The first access after each reset is a register write that is read back, but no block that drops that access was simulated. Copies of each of the four with one expected byte flipped, with the reset or abort moved past the end of the layer, without the reset, or with the write count started before the layer that the reset stops failed their checks (seed 1), and so did a copy of ``stride2_abort_reset_writes_f2`` whose abort had drained before the reset. The model check recomputes no case of these flows in plain loops. The rerun's expected bytes of the three INT8 cases were recomputed once in plain loops outside the suite and matched, and those of ``fp16_stride2_reset_writes_f2`` rest on the model. The two stride-2 proofs (``s2w_start``, ``s2w_mid``) start from one fixed stride-2 layer at depth 20, and the free descriptors of every proof stay stride 1. The accumulator bench lets one step stand for up to 512 equal input blocks to reach the 8,192-channel bound, and the post-processing bench times its full rate from each job's 16th beat. The FP16 stride-2 model and its plain-loop check were written from the same rules; the independent checks of FP16 are onnxruntime's float16 Conv, within the accuracy bound, and the float64 accuracy runs.
   * - SPARSE verification
     - one sequencer proof (``sparse_mid``) starts from a resident SPARSE layer of three input blocks at its first compute task, and reaches a full pair step and the last odd pair within its depth. No proof starts from a streaming SPARSE layer, and the loads of a sparse layer's sets before its first compute task are proved for dense layers only. The sequencer bench checks the chunks against its own loop-nest reference, which the sequencer's designer wrote. The kernel transform bench packs its sets and decodes their expected values from the specification's layout with code written together, so a shared misreading would show only at the top level against the model. The largest top-level SPARSE case has 2,112 input channels (``sparse_saturate``), so the 8,192-channel bounds are reached only in the model, the accumulator bench (where one step stands for up to 2,047 equal lane pairs) and the array bench. The output transform's bound of 2^34.9 rests on the model's search over extreme input tiles, and an assertion in the accumulator checks it in every run.
   * - Waived mutants
     - M21 (reset value of the post-processing's context claim) survives every test and is the one waived row. The invariant that makes it equivalent is proved by k-induction, but the outputs of the design and the mutant are compared only to depth 12 (``make mutant-proofs``). The twelve rows drawn over the FP16 lines fell in the accumulator, the input transform and the FP library only.
   * - Mutants proved equivalent
     - M35, M58 and M60 survive every test and are proved equivalent for every input by ``make mutant-proofs`` (listed in ``dv/mutants/equivalent.tsv``), so they are not waived. M35 changes a first value that every branch of the following case overwrites, and a combinational proof compares both versions of the function. M58 changes a minimum whose two arms are equal at the changed comparison. M60 changes the reset value of ``last_group_r``. For each, a miter of the design's tiler and the mutant's proves by k-induction that every output and every register agree in every cycle from the same all-zero power-up state, for every input sequence. The M60 proof leaves ``last_group_r`` itself out, because it differs in the cycle after each reset or clear. eqy did not finish on the tiler within 500 s, so neither row has an eqy proof. Each row still runs one case in ``make mutants``, which must not kill it.
   * - Mutant killed by an assertion
     - M18 (reset value of an accumulator pipeline flag) writes stale data into a row that every accumulation overwrites before reading it. Only the accumulator's row-hazard assertion sees it.
   * - Two-state reads out of range
     - the simulator's two-state mode wraps a read outside an unpacked array to a valid entry instead of X, so such faults are seen only by the four-state tests (``itx_four_state``).
   * - Coverage counting
     - hits made while reset is asserted count. Verilator counts no continuous assignment as a line, and never counts a branch or line whose body is a ``return`` inside a function, whatever calls the function, so branch points of ``pnp_itx_fetch``, ``pnp_vpu_lane`` and ``pnp_vpu_pool`` and three lines of ``pnp_seq_comp`` show as missed although the cases take them. ``pnp_csa.sv`` line 43 tests a parameter that is true in every instance.
   * - KEEP outside the streaming order
     - the descriptor check clears the latched KEEP bit unless the layer streams, and the tiler also reads KEEP only in the streaming order, so a fault that drops either of the two gates changes no task. A copy of the sequencer with the check's gate removed passed ``seq_keep_ignored``, which runs depthwise and resident layers with KEEP set. The unit tests therefore show the specified outcome but cannot catch such a fault.
   * - Error on a kept input's chunk at the unit level
     - ``seq_keep_error`` drops the failing descriptor a few cycles after a later chunk's weight load is handed over, as the command processor does on the error, and checks the halt, the clear and a rerun task by task. The sequencer's bench has no DMA, so it does not check that the failing descriptor's remaining loads make no bursts.
   * - KEEP at the top level
     - ``stream_keep_clear_fits`` and ``stream_keep_clear_one_chunk`` show that a streaming layer with KEEP clear loads its input once per output block only through a lower bound on the run's read beats, and ``stream_keep_read_once`` shows the kept input only through an upper bound; neither looks at single loads. ``stream_keep_clear_resident`` failed on the RTL with the old automatic rule (the review's fault) and passes on the RTL with KEEP. In ``keep_ignored`` the depthwise layer's IN regions have room for BLOCKS planes only, so a check that sized them for IB planes would refuse the descriptor. That was reasoned, not run against a faulty copy, and the resident layer of that case reads the same planes with or without KEEP, so it cannot fail from KEEP. ``stream_keep_chain_spad_nofence`` passes, but like the ``region_wait_*`` cases it cannot show that the wait opens no race window.
   * - Accuracy from RTL runs
     - the testbench has no memory dump, so the RTL figure of ``make accuracy`` reads the output bytes of top-level runs that passed the bit-exact check against the model. A run that fails gives no figure and fails the target.
   * - Weight-set monitor outside its cases
     - the weight-set monitor fails a case only when the case gives each layer's weight sets (``wset_layers``), as ``fp16_f4_late_wset``, ``fp16_f4_late_wset_keep`` and ``measure_fp16_56x56_f4`` do. Every other top-level case only prints its record, so a broken pairing of requests, full sets and swaps there is printed but fails nothing. The monitor was run with ``wset_layers`` on 16 further cases of every mode, outside the suite, and every layer's count of full sets matched the model's passes. With a deliberate test bug in a copy of the RTL before the KEEP bit, whose full-set flag rose 8 cycles late, the monitor's longest swap to full set rose from 32 to 40 cycles on ``fp16_f4`` and its longest fill time from the later of swap and request from 60 to 68 cycles on ``fp16_f4_late_wset_keep``.
   * - Aborts against halts at the unit level
     - ``cmd_abort_meet`` holds the datapath's busy input high after a halt, so that an abort from the halt stays open while STATUS is read. The top level never shows a busy datapath in a halt. The same cases run back to back without it, and there STATUS.HALTED is checked only when the abort output shows the abort still running. An ABORT written in the cycle of the halt, and CTRL.ENABLE cleared while a fetch request waits for its handshake, are not tested.
   * - Cases the script cannot target
     - the same-cycle APB and hardware updates, abort in the completion cycle and PROD_IDX written during an abort are checked in the command processor's unit bench only; no top-level script can time them.
   * - Load tasks at the top level
     - the load tasks and burst rules of the specification (Load bursts) are checked burst by burst only in the DMA unit bench (``dma_short``, ``dma_burst_limit``). The sequencer bench checks the planes of input band loads and that a chunk's input load holds at most BLOCKS planes, but not the planes of residual loads, and no top-level case compares the AXI read bursts with the list of load tasks. The top-level testbench checks data and counts read traffic.
   * - Plane offsets past 4 GiB
     - the ``plane_offset_4g_*`` cases place the first plane of a weight group (output, residual and depthwise input) or of a streaming chunk 4 GiB and more from its tensor's base, across a 4 GiB boundary, each an INT8 layer of three channel blocks with BLOCKS 2 and a plane pitch of 0x8000_0100. No FP16 case and no F(2x2) or SPARSE layer runs at such pitches at the top level, and no case has a group offset of exactly 2^32, where an offset kept in 32 bits would land on the first plane. The sequencer bench runs its shape, streaming, depthwise and random tests with plane pitches of 0x8000_0100 (``+big_pitch``), and the DMA bench steps planes and first rows across 4 GiB (``dma_far``).
