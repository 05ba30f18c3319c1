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
     - the latest run of ``.ci/run`` under ``taskset -c 0,1`` took 6,672 s, inside CI's two hours (7,200 s) but past the project's aim of 6,000 s, with 12,675 s of processor time (the README, CI, gives each step). A run on the other six processors at the same time used 14,274 s. Both miss the aim of at most 12,000 s on 8 processors, and no run alone on 8 processors was made. Short cases and unit bench cases now run the simulator's compiled form, which cut their processor time by more than half. What is left is mostly the 93 top-level cases with a cycle budget of 150,000 cycles or more (about 4,000 s, on the simulator's own command), coverage (about 2,600 s, a third of it the top-level build), formal (1,700 to 1,900 s) and mutants (about 1,100 s). Each new feature adds cases, so the margin of 528 s under two hours on 2 processors will not hold for long.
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
   * - Post-processing write lanes
     - the post-processing uses two of its four scratchpad write lanes in INT8, so grant stalls are absorbed less well than they could be.
   * - DMA short rows
     - a box of 7-pixel INT8 rows (a 7x7 image of 256 channel blocks with one pad pixel at each side) is read in 209 shared bursts but reaches only 42.5% of the read bandwidth at 150-cycle latency and 42.0% at 200 (``make dma-bw``). The realigner is the limit: each row of 10 pixels writes 5 scratchpad words in 3 chunks, one chunk a cycle, pad rows included. Write bandwidth is not measured.
   * - Load of the CI run
     - every job of a CI run holds one slot for each processor that it keeps busy (the README, CI, Slots). The two latest runs of ``.ci/run`` ran at the same time on one 8-processor machine, one under ``taskset -c 0,1`` and one under ``taskset -c 2-7``, so each run's load average counts the other: it stayed near 8 (highest 8.71) while both ran. No run alone on 8 processors was made on the final runner, so its closing load average alone is not known.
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

These runs are outside CI. Slack figures are the synthesis tool's layout
estimates at the slow corner against the 2,500 ps clock.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - Full-size synthesis (``make synth``)
     - misses 400 MHz at the slow corner by 33 ps, 1.3% of the period, in the timing of the whole design, on the final RTL with SPARSE (``make synth SYN_THREADS=4``: 2,767,736 cells, 866,403 um2). Its worst path lies in the FP16 kernel transform (``u_ktx/u_fp.g_lane[16].u_lane.quot_carry_r[0]`` to ``value_r[30]``), whose RTL was the same in every run below. Per unit (slack against the full period and unused share in ps): cmd +36.7, 78.7; dma +17.5, 41.8; spad +17.9, 35.2; seq +32.7, 19.1; itx +73.0, 128.6; ktx +64.7, 60.8; mac +76.0, 129.7; acc +89.3, 103.2; vpu +18.8, 13.8; and +11.6 ps for the paths of the top. Five runs were made with SPARSE, each after one change, and each failed a different path. With the load payload taken from tiler registers it gave -119 ps at the descriptor check's multiplier (``u_seq/u_check.u_mul.b_r`` to ``partial_r``). Taking that multiplier two bits a cycle gave -76 ps at the DMA load walker's multiply-accumulate (``u_dma/u_ld_walk.mul_acc_r[0]`` to ``mul_acc_r[39]``, 2,765,816 cells). One carry-select adder shared by the walker's steps, and carry-select adders for its plane and row steps, gave -75 ps at the tiler's chunk weight address (``u_seq/u_tiler.nib_r[0]`` to ``chunk_wgt_addr_r[38]``, 2,765,096 cells), behind a compare of the chunk size. Registering that compare gave -36 ps at the chunk input address (``u_seq/u_tiler.cfg_r[794]`` to ``chunk_in_addr_r[37]``, 2,766,432 cells), behind the shift and subtract of a small chunk's stride. Taking the small-chunk strides from registers gave the figure above. Before SPARSE, with the INT8 post-processing products over two stages, it gave -56 ps at the sequencer's next-band load payload. No clock was relaxed and no exception added. ``make gls`` passes on the netlists of the last two runs.
   * - Full-size synthesis, run before
     - on the RTL with stride-2 F(2x2) and the post-processing products in one stage, ``make synth`` missed by 36 ps at ``u_vpu/g_pixel[0].g_lane[1].u_lane.t_r`` to ``pp_hl_r`` (2,647,694 cells, 847,433 um2, vpu +19.5 ps with 13.8 ps unused). Two earlier rounds had split the lanes' adds by carry select and given the partial products register copies of their operand, and each moved the worst path to the next wide adder or multiplier of the post-processing (-144, -45, -47 and -79 ps). Runs of the same logic differed by about 11 ps.
   * - Post-processing unit synthesis
     - ``make synth-units SYN_UNITS=pnp_vpu SYN_THREADS=3`` with the requantization product over two stages gave +195.1 ps (150 ps unused), with its worst path at the leaky-slope product (``leaky_mult_r`` to ``leaky_hi_r``, 45 ps beyond the aim) and the residual product the worst before repair. With the leaky-slope and residual products also over two stages it gave +151.4 ps (150 ps unused, 496,991 cells), with the worst paths in the FP16 lanes, from an FP32 adder's output register into the next FP32 multiplier's first stage (1.4 ps beyond the aim). The FP32 multipliers were left as they are.
   * - Full-size synthesis on the release 1.0 RTL
     - met 400 MHz at the slow corner with 6 ps to spare in the timing of the whole design. Two runs in empty build folders gave the same netlist and reports byte for byte (2,599,694 cells, 842,215 um2), so their spread is 0 ps.
   * - Carry-select sums
     - synthesis builds a wide sum as a ripple chain where the unit's own estimate has time to spare, and the whole-design timing then fails it. Such sums are therefore split by carry select, with both upper halves under ``keep``, at unchanged latency and results, in one adder module (``pnp_csel_add``) with the width and the split point as parameters: the FP16 input transform's column and row sums of B^T d B (reduced to a sum and a carry word first, split at bits 23 and 24), the INT8 post-processing lanes' zero-point, residual and output zero-point adds and the middle and high terms of the requantization product (split at bit 16), and the join of the FP32 multipliers' quarter products (a sum and a carry word, split into 24-bit halves).
   * - Post-processing FP16 operands
     - every FP32 multiplier and adder of the FP16 lanes and the FP16 pooling normalizes in one stage and rounds in the next. The scale, the residual scale and the leaky slope are constant for a job, so each lane unpacks and triples them a stage ahead of the value, into registers of its own under ``keep``, and the product stage splits the value, not the operand, into quarters. With the operand recoded in the product stage, one slope net under ``dont_touch`` drove some 24 partial-product gates unbuffered, and the whole-design timing turned the unit's +18.6 ps into -121 ps.
   * - Unit synthesis
     - in the synthesis that ``make pnr`` runs for layout, each unit that stride-2 F(2x2) changed met the clock in its own timing: seq +150.2 ps, itx +156.9 ps, ktx +165.9 ps, acc +129.8 ps and vpu +164 ps. The synthesis tool spends spare time on area, so the same RTL gave between +1.8 and +45 ps for the post-processing in different runs of ``make synth``.
   * - Layout (``make pnr``, ``make equiv``)
     - every unit routes with no router DRC violation and no negative slack at either corner, and its routed netlist is proved equal to its RTL (see the layout table below). Every unit that SPARSE changed (sequencer, input transform, kernel transform, MAC array, accumulator and post-processing) was laid out and proved again on the current RTL. The DMA and the sequencer, which have since changed for timing, were laid out and proved again on the final RTL.
   * - Netlist simulation
     - ``make gls`` passes on the netlist of the final run of ``make synth`` above, as it did on the run with the post-processing products over two stages. From X, with reset held for one edge, 3 of the 9 control outputs are unknown before the first clock edge and every control output is known in the 1,000 cycles after it (``gls_reset``), and ``direct3x3_s1_pad1`` matches its 1,008 expected bytes on the netlist. Only that one top-level case runs, and cell timing is not simulated. Synthesis turns 1,482 register bits into constants because their value can never change, and for a bit without a reset it takes that constant as the power-up value, so those bits never start from X in the netlist run.
   * - Macro timing
     - the macros' Liberty files have one corner, so the same macro timing serves both corners.


The layout table gives the last ``make pnr`` and ``make equiv`` run of each
unit. The sequencer, DMA, input transform, kernel transform, MAC array,
accumulator and post-processing rows are on the current RTL, with SPARSE and
the timing changes of the DMA walker and the tiler. The command processor
and scratchpad rows are on the release 1.0 RTL, and neither stride-2 F(2x2)
nor SPARSE changed their logic. Cells are the
standard cells of the routed unit. Slacks are in ps, from the routed unit
timed again at each corner. DRC is the router's count. Layout time and peak
memory cover the layout steps, which ``make pnr`` prints. Synthesis and the
checks come on top.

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
     - whole (note 7)
     - 9,891
     - 0
     - 58.6%
     - 563.8
     - 25.2
     - 1,247.6
     - 8.9
     - 0
     - proved
     - 0.5 min
     - 0.4 GB
   * - dma
     - whole (note 1)
     - 109,604
     - 13
     - 50.8%
     - 494.9
     - 14.3
     - 1,082.0
     - 4.7
     - 0
     - proved
     - 3.0 min
     - 1.6 GB
   * - spad
     - a quarter (note 2)
     - 136,620
     - 88
     - 46.9%
     - 48.8
     - 19.0
     - 643.1
     - 19.3
     - 0
     - proved
     - 13.1 min
     - 3.6 GB
   * - seq
     - whole
     - 62,559
     - 0
     - 51.1%
     - 307.6
     - 35.4
     - 845.9
     - 9.1
     - 0
     - proved
     - 1.9 min
     - 1.0 GB
   * - itx
     - whole (note 6)
     - 337,488
     - 0
     - 58.8%
     - 389.7
     - 27.6
     - 1,055.1
     - 5.8
     - 0
     - proved
     - 21.4 min
     - 3.9 GB
   * - ktx
     - whole
     - 440,966
     - 0
     - 50.4%
     - 498.2
     - 24.2
     - 912.7
     - 6.2
     - 0
     - proved
     - 12.2 min
     - 5.6 GB
   * - mac
     - 2 of 16 position groups (note 3)
     - 163,000
     - 0
     - 51.5%
     - 336.1
     - 16.2
     - 1,235.4
     - 11.8
     - 0
     - proved
     - 8.9 min
     - 2.2 GB
   * - acc
     - whole (note 4)
     - 582,913
     - 160
     - 50.1%
     - 160.3
     - 37.8
     - 981.0
     - 6.7
     - 0
     - proved
     - 39.7 min
     - 6.8 GB
   * - vpu
     - whole (note 5)
     - 581,082
     - 0
     - 49.1%
     - 217.3
     - 3.4
     - 945.9
     - 2.2
     - 0
     - proved
     - 27.0 min
     - 6.9 GB

Notes on the rows:

1. The DMA's router violations lay on M4 at the pin edges of its 13 register
   files, where the router entered a pin by a via from M5 whose M4 cover ends
   0.065 um from the macro's wide M4 blockage, which needs 0.072 um. The
   placement in ``syn/pnp_dma_macros.tcl`` therefore keeps M5 off each pin
   column, so every pin is entered on M4 from outside the macro, and stands
   back-to-back register files 0.248 um apart, because at 0.008 um their M1
   to M3 blockages gave the last 18 violations.
2. The scratchpad is laid out at a quarter of its size (``LINES`` 1024 and
   ``WBUF_WORDS`` 1024 in ``syn/pnp_spad.mk``, 88 macros in place of 328),
   from the same RTL, constraints and layout settings, because the full size
   did not route. Its run (a die of 1,099 by 770 um at 55% utilization, with
   the pin placer's clock pin at a corner) stopped in global routing with
   9.4% of the die over capacity, up to 225% at the pin edge of a bank's
   spine. Each bank is 16 macros in 8 rows, so 2,048 read-data pins stand on
   the pin edges of its spine, and each channel between spines meets the pin
   edges of two banks, about twice what the vertical tracks of an 18 um
   channel carry. Its clock tree was also 990 ps deep at the slow corner and
   598 ps at the fast one. The layout gives the port clock the slow corner's
   latency at both, so hold repair put 55,574 buffers on the output paths and
   left setup at -388.7 ps and hold at -184.4 ps after the clock tree. By
   estimate, channels twice as wide need a core about 1.5 mm wide, which
   deepens the clock tree further, so the full size was not run again. The
   reduced layout uses 45% utilization, has the clock pin in the middle of
   the top edge (``syn/pnp_spad_pins.tcl``) and repairs hold with a 50 ps
   margin, because the macros' Liberty gives a 50 ps hold time at both
   corners and detailed routing took up to 16 ps of hold slack from the
   register paths into them (two runs with 5 and 20 ps margins failed hold at
   the fast corner by 2.2 and 3.7 ps). ``make equiv`` sets the same
   parameters on the RTL.
3. The MAC array is laid out with 2 of its 16 position groups
   (``POSITION_GROUPS`` in ``syn/pnp_mac.mk``), because the whole array of about a million cells is estimated
   at an hour and 16 GB of layout. The array's control still drives two groups
   placed apart, so its nets to every group are buffered, wired and timed, at
   an eighth of the full load. ``make equiv`` sets the same parameter on the
   RTL. Every unit other than the MAC array and the scratchpad is laid out
   whole. Its proof took about 5.5 minutes on the current RTL, on a machine
   loaded with other jobs.
4. The accumulator's proof took about 4 minutes on the current RTL, and 3.2 minutes with a peak of 13.2 GB on the RTL before.

5. The post-processing is laid out whole. Its RTL has no parameter that sets
   its lane or pixel count (``LANES`` and ``DRAIN_PX`` are constants of the
   shared package), so it has no reduced size from the same RTL. Its proof
   took about 4 minutes on the current RTL, which has the two-stage INT8
   products, the shared carry-select adder and the sparse correction term,
   and 6.2 minutes with a peak of 11.0 GB on the RTL before.
   Earlier layouts of older RTL took up to 48.6 minutes and 6.5 GB on a
   loaded machine, and one was ended by the out-of-memory killer in clock
   tree synthesis while other jobs held most of the memory.

6. The input transform's proof took about 4 minutes on the current RTL,
   1.4 minutes with a peak of 6.6 GB on the RTL with stride-2 F(2x2), and
   3.8 minutes on the release 1.0 RTL. On the RTL before its FP16 column and
   row sums went to carry select, the proof from any power-up state ran out
   of its budget of 7,200 s (exit 2, 11.0 GB at its peak) while the machine
   was loaded with other jobs, and the checker reported that it had found no
   relation between the registers of the two designs. Why that RTL was so
   much harder to prove was not traced.

7. The command processor's row is on the release 1.0 RTL, which clears
   ``STATUS.BUSY`` when an abort ends or the engine halts.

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
     - hits made while reset is asserted count. Verilator counts no continuous assignment as a line, and never counts a branch or line whose body is a ``return`` inside a function, whatever calls the function, so branch points of ``pnp_itx_fetch``, ``pnp_vpu_lane`` and ``pnp_vpu_pool`` and three lines of ``pnp_seq_comp`` show as missed although the cases take them. ``pnp_ktx_csa.sv`` line 43 tests a parameter that is true in every instance.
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
