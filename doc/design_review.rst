Design review findings
======================

The plan was reviewed twice before design work by reviewers who had only the
requirements and the plan, each working concrete cases through it. The FP16
plan was reviewed once more after the INT8 datapath was built, the
deep-layer change once after it was built, and the stride-2 Winograd plan
and the plan for pruned Winograd-domain weights once each before their design
work. The tables keep every
finding that held: the failing case, its severity, the fix now in the design
or the reason for none, and the test or run that covers it. A test that is not
written yet is marked so and listed in Known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 36 10 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - FP16 F(4x4): only position round 0 of a batch's first pass writes its rows, so rounds 1 and 2 add to old sums or reset garbage
     - data corruption
     - write or add is decided per accumulator row: the first pass that reaches a row writes it
     - ``fp16_f4_batches_blocks`` (random RAM contents), ``acc_fp_f4_stale``
   * - 2
     - FP16 Winograd with transformed operands rounded to FP16 misses the accuracy bounds (2^-5.8 in F(4x4) at 3 channels, 2^-8.3 in F(2x2) at 1 channel)
     - target miss
     - transformed operands are FP32 (8-bit exponent, 24-bit significand), and four cells form one exact 24x24 multiplier per lane
     - ``make accuracy`` at 1, 3, 8 and 64 input channels, both tile sizes
   * - 3
     - FP16 F(4x4) with finite inputs of magnitude 700: a transformed value of 70,000 overflows FP16
     - data corruption
     - as 2: the FP32 operand holds it
     - ``fp16_f4_max_inputs``, ``itx_fp16_special``
   * - 4
     - streaming chunks: block 1's first chunk waits for WGT0, which the same batch task still holds
     - hang
     - one compute task per batch, output block and chunk, each the last use of its WGT and IN slots. The accumulator carries between them
     - ``seq_stream``; ``stream_chunks``, ``stream_chunks_f2``
   * - 5
     - 3x3 layers of 4,096 to 8,192 input channels need 0.75 to 2 MiB for one band, and narrow rows waste whole lines
     - layer rejected
     - word-granular pitches from the descriptor, and the streaming order chunks the band's input blocks
     - ``deep_1x1_8192``, ``deep_3x3_8192``, ``deep_3x3_8192_f2``
   * - 6
     - descriptor 6's prefetch gets DECERR while descriptor 5 stores its last band, and an abort-like clear drops 5's store
     - data corruption
     - older descriptors complete, and the failing one and younger ones issue nothing more and drain. CONS_IDX stays at the failing one
     - ``cmd_errors``; ``err_fetch_next_decerr``, ``err_load_next_while_store``
   * - 7
     - reset in mid-traffic without resetting the AXI slave: old read data is taken as the next descriptor
     - data corruption
     - the AXI port is in the block's reset domain and the slave port is reset with it. Abort, idle, then reset stops the block without resetting the interconnect
     - ``reset_mid_traffic``, ``reset_after_abort``, ``reset_after_abort_slow_writes``, ``top_reset_first_access``, ``dma_reset``, and for stride-2 F(2x2) ``stride2_reset_stream_f2``, ``stride2_reset_writes_f2``, ``fp16_stride2_reset_writes_f2``, ``stride2_abort_reset_writes_f2`` and ``stride2_abort_done_reset_f2``
   * - 8
     - INT8 F(2x2) with pooling and 7 tiles a row: tiles (0,6) and (1,0) were paired into one word
     - data corruption
     - pooled pixels pair by tile-column parity within a row, and a last tile at an even tile column writes a padded word that the store clips
     - ``vpu_random``; ``pool_f2_w10``, ``pool_f2_w14``, ``pool_f2_w26``, ``pool_f2_w14_bands``, ``pool_f2_w14_batches_max``
   * - 9
     - 7x7x2,048 to 512 F(2x2): parameters inside a weight half push two 1x1 blocks of 8,192 channels over
     - target miss
     - word-granular rows, and parameters in their own buffer
     - ``measure_int8_7x7_2048_f2`` in ``make perf`` with KEEP clear (29.70% array busy) and ``deep_int8_7x7_2048_f2`` in ``make perf-deep`` with KEEP (61.29%), listed in Known issues (Narrow deep INT8 layer)
   * - 10
     - 1x1 INT8 with 16 input channels: 192-cycle passes against a 256-cycle drain
     - throughput, no target
     - none, because a wider post-processing costs 32 more 32x32 multipliers and no figure asks for it. The limit is listed in Known issues (1x1 layers with few input channels)
     - ``measure_1x1_c16`` (array-busy figure in the README)
   * - 11
     - an FP16 layer followed by an INT8 layer: 2-stage INT8 results meet the last 4-stage FP16 results in the accumulator
     - data corruption
     - one latency into the accumulator, or the sequencer empties the array at a format change
     - ``fp16_then_int8``, ``int8_then_fp16``, ``seq_format``, ``acc_fp_mixed_tight``
   * - 12
     - layer B loads into a region that layer A's OUT slot will still be written to: the slot was FREE between bands, so B's region check passed once and was never repeated
     - data corruption
     - a region counts as in use until the last queued or running task of the older layer that uses it has finished, and the new layer's first task waits for that
     - ``seq_cross``; ``region_wait_in_on_out``, ``region_wait_in_on_out0``, ``region_wait_out_on_in`` and their F(2x2) twins
   * - 13
     - streaming order: block 1's parameters overwrite block 0's while block 0's last chunk still computes, so block 0 is requantized with block 1's records
     - data corruption
     - the parameter halves have their own slots, alternating per output block (streaming) or weight group (resident), freed after the last drain that reads them
     - ``seq_stream``; ``stream_params_blocks``, ``stream_params_blocks_f2``
   * - 14
     - direct 3x3 with pooling and 40 or 7 tiles a row: batches of whole rows split the row pairs of pooling windows
     - data corruption
     - pooled direct batches hold complete row pairs, or segments of up to 32 columns across both rows, in pair order
     - ``seq_pool``; ``pool_direct_w560_max``, ``pool_direct_w640_avg``, ``pool_direct_tc7_batches_max``, ``pool_max_tc5``, ``pool_avg_tc7``, ``pool_max_tc13`` and their twins
   * - 15
     - descriptor 6 fails first, then older descriptor 5's write fails. Only 6 is reported and 5 is taken as complete
     - data corruption
     - until the halt an older descriptor's error replaces the recorded one, and the halt waits for every older response
     - ``cmd_errors``; ``err_younger_then_older``, ``err_younger_read_then_older_write``
   * - 16
     - FP16 depthwise with a diagonal weight set: infinity times an off-diagonal zero is NaN and spreads to all eight channels
     - data corruption
     - off-diagonal products are forced to +0 in depthwise mode, and the model computes each channel alone
     - ``fp16_depthwise_inf``, ``mac_fp_directed``

Review of the FP16 plan
-----------------------

After the INT8 datapath was built, the FP16 plan was reviewed once more by a
reviewer who had the requirements, the plan and the FP16 numerics of the
interface specification, and who worked FP16 cases through them. The tests
named here were written with the FP16 datapath.

.. list-table::
   :header-rows: 1
   :widths: 4 36 10 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 17
     - FP16 accumulation as first planned, two lanes a cycle with each pair sum added to the FP32 accumulator: one FP32 addition a cycle feeds one running sum, and one accumulator row is read, added and written in four consecutive cycles
     - cannot meet timing
     - a position group works as 2 output channels by 8 lanes, the eight products of each channel form one fused dot product, and the accumulator makes one read-modify-write per row per step
     - unit synthesis of the array and the accumulator at 400 MHz (``make synth-units``), and the accumulator's hazard assertions in ``acc_fp_random`` and ``acc_fp_full_rate``
   * - 18
     - 1x1 FP16 with x = [1, 2^-11, 2^-12, 0, 2^-12, 0, 2^-12, 0] and w = [1, 1, 2^-12, 0, 2^-12, 0, 2^-12, 0]: rounding each pair sum gives 0x3C00, a fused sum gives 0x3C01. A bias of -0 gives -0 or +0 depending on whether the first pass writes or adds
     - model and RTL disagree
     - the specification fixes the fused sum (anchor, guard bits, sticky bit with negative addends, sign of zero, special values) and one operand width, 24-bit significands on cells with an unsigned mode, before model or RTL is written
     - ``mac_fp_directed``, ``acc_fp_directed``, ``fp16_review_fused_sum``, and the model's own checks
   * - 19
     - NaN through ReLU: the rule t > 0 ? t : +0 turns NaN into +0, while the special-value rule keeps NaN. A model that computes B^T d B as matrix products multiplies the zero coefficients by NaN and spreads it to all four outputs of an F(2x2) tile
     - model and RTL disagree
     - ReLU and ReLU6 pass NaN, and terms with a zero coefficient in B, G and A are left out. The specification states both.
     - ``fp16_specials_none``, ``fp16_specials_relu``, ``fp16_specials_relu6``, ``fp16_specials_leaky``, ``fp16_nan_tile_corner``
   * - 20
     - FP16 F(4x4), 960 pixels wide, 64 to 64 channels: the two input regions need 92,352 words in the resident order, or 72,984 with the output region in the streaming order, against the 65,536 words of the scratchpad. FP16 F(2x2) with a residual fails as well
     - layer rejected
     - column strips with halo columns, the strip width given by the descriptor
     - ``strip_wide_f4_960``, ``strip_wide_f2_960_res``, ``strip_wide_int8_1920_res``, ``seq_strip``
   * - 21
     - F(4x4) with 64-tile batches: 64 tiles of 36 positions need 2,304 accumulator rows per channel block against 1,024
     - requirement not met
     - F(4x4) batches hold 16 tiles. The specification states this departure from the 64-tile batch of the requirements, with its reason.
     - ``fp16_f4_batches_blocks``, ``fp16_f4_segments``, ``seq_wino4``

The reviewer also found these to hold:

- With FP32 operands the final rounding to FP16 dominates the error, at 2^-11
  or less against bounds of 2^-9 and 2^-7.
- FP32 sums stay below 2^48, so nothing overflows.
- The fused dot product fits four stages at 400 MHz if the multiplier's second
  stage recombines the cell products and takes the exponent maximum.
- An F(4x4) weight set takes about 36 cycles, within one 64-cycle pass.

Review of the deep-layer change
-------------------------------

The deep-layer change lets rows of a load box share one AXI read burst and
lets a streaming layer keep its input band for every output block. It was
reviewed against the requirements and the interface specification alone, by
working concrete cases through the changed loop order and the DMA's burst
rules.

.. list-table::
   :header-rows: 1
   :widths: 4 36 10 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 22
     - a row R whose first beat is the last beat of the row P before it, with P the 16th row of its burst: the specification said both that the shared beat is read once, in P's burst, and that R, kept out by the 16-row limit, starts a new burst at its first beat
     - specification contradiction
     - the shared beat is read once only when R joins P's burst. Otherwise R's burst starts at R's first beat and counts its rows from R, so the shared beat is read twice. The RTL already did this, so only the specification changed
     - ``dma_burst_limit``: the limit at a shared beat in INT8 and FP16, across a pad row between planes, at the end of a block and at a task boundary, against the bench's data model and its expected AR addresses and lengths
   * - 23
     - the specification did not say whether one load task covers one plane or every plane, nor how residual loads and the input rows of chunks are grouped, so the bursts shared across planes could not be predicted
     - specification gap
     - the specification lists the load tasks of both loop orders with their planes and rows, walked planes outermost, and states that rows of two tasks never share a burst
     - ``dma_burst_limit`` (two tasks whose boundary rows share a beat); the sequencer bench's checks of input band and chunk planes. No top-level case compares the read bursts with the list (see Known issues, Load tasks at the top level)
   * - 24
     - a residual load of a layer with SRC_SPAD set: the first condition of burst sharing read "the task reads memory (SRC_SPAD clear)", although residual, weight and parameter loads read memory whatever SRC_SPAD says
     - specification error
     - the condition names the loads that read memory: residual, weight and parameter loads always, and input loads with SRC_SPAD clear. The RTL applies SRC_SPAD to input loads only
     - ``stream_chain_spad`` and its F(2x2) twin (a residual from memory beside an input from the scratchpad, against the model)
   * - 25
     - the Activations section still said that the block reads only the pixel blocks of the tensor, while shared bursts read the gaps between rows
     - specification error
     - a load task may read every whole beat from the lowest to the highest byte it needs. That memory must have no read side effects and must answer OKAY, and an error on a gap beat is reported against the task's descriptor. The rule is stated once, under Activations
     - ``dma_short_err`` (SLVERR and DECERR on a gap beat and on a joined row, reported against the descriptor with the shared burst's address)
   * - 26
     - a streaming layer that kept its input widened its scratchpad footprint past min(BLOCKS, IB) planes on its own, over a resident tensor that software had placed beside it
     - data corruption
     - the descriptor's KEEP bit (word 0 bit 7) makes the kept input opt-in, and with KEEP the descriptor checks size IN0 and IN1 for IB planes
     - ``seq_keep_clear``, ``seq_keep_ignored``, ``seq_keep_edge``; top-level ``stream_keep_clear_resident`` (a resident tensor just past the KEEP-clear extent survives), ``stream_keep_clear_fits``, ``keep_ignored``, ``invalid_keep_region_fit``, ``invalid_keep_overlap``, ``invalid_keep_pitch`` and the F(2x2) twins
   * - 27
     - with a kept input, an error in the middle of a band could leave the kept input's ownership or queued tasks behind, so that the engine could hang after ERR_CLEAR. The halt state was not specified
     - possible hang
     - the specification states the halt state: queues cleared, partial sums discarded, and ERR_CLEAR reruns the failing descriptor from its first task
     - ``seq_keep_error``, ``seq_keep_error_fp`` (every slot free and the queues empty after the clear); top-level ``stream_keep_err_chunk_weights`` and its F(2x2) twin (the rerun is bit exact)
   * - 28
     - a layer of one band still needs IN1 sized for IB planes with KEEP, although it never loads IN1
     - target miss
     - none. It is listed in Known issues (KEEP sizes both IN regions)
     - none
   * - 29
     - a layer with SRC_SPAD set and FENCE clear: its outcome was not stated
     - specification gap
     - the specification states the outcome: the region wait holds the reader's first task until the writer has stored the tensor, so FENCE is needed only for memory
     - ``stream_keep_chain_spad_nofence`` and its F(2x2) twin

The review also worked through the balancing of chunks, the ownership of
regions across output blocks, the wait budgets and the burst geometry, and
found them sound.

Review of the stride-2 Winograd plan
------------------------------------

The plan for stride-2 F(2x2) by phase decomposition was reviewed against the
requirements, the plan and the interface specification, by working stride-2
cases through the new mode step by step.

.. list-table::
   :header-rows: 1
   :widths: 4 36 10 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - FP16 stride-2 F(2x2) with PAD clear and IN_W 4 (OUT_W 1): input column 3 is read by no stored output but lies in the tile as phase column q = 1, b = 1. A NaN there enters V column 1 (d1 + d2) and makes output 0 NaN, where direct stride 2 gives a finite value. The same happens at IN_W 114 (outputs 54 and 55) and for the rows
     - FP16 result differs from direct
     - the input loads take the image as min(IN_W, 2*OUT_W + 1 - P) pixels wide and min(IN_H, 2*OUT_H + 1 - P) rows high, and pad beyond that as beyond the image. INT8 results do not change
     - ``fp16_stride2_edge_nan_f2`` (PAD clear, even inputs from 4x4 to 114x6, NaNs and infinities in the last row and column and one in a column that is read, one layer in strips); ``stride2_sizes_pad0_f2`` (INT8, even inputs whose last row and column no output reads)
   * - S2
     - 14x14x512 to 7x7x512 INT8 stride-2 F(2x2): batches of 9 tiles give 9-cycle passes, but each phase's weight set takes at least 9 cycles to read and longer to fill, so the array idles
     - throughput, no target
     - none. The interface specification states that layers with outputs of 9x9 and smaller run at the pace of their weight sets and gain little over direct stride 2. The measured 7x7-output layer takes 0.863 times the cycles of direct stride 2, with the array busy in 36.00% of cycles, so the plan's expectation that it runs no faster than direct stride 2 was pessimistic
     - ``deep_int8_14x14_512_stride2_f2`` and ``deep_int8_14x14_512_stride2_direct`` in ``make perf-deep``, array busy and cycles of both modes
   * - S3
     - the plan's bounds: a transformed weight reaches 512, not 508, because weights of -128 are legal. A product reaches 2^18 and needs 20 signed bits, not 19. The INT8 read peak is 16 words, at the first tile of a tile row, not 12
     - wrong figures
     - the figures are corrected in the specification. The 11-bit weights, the 35-bit sums and the reads from 16 distinct banks still hold
     - ``stride2_extreme_f2`` (every weight -128, so transformed weights of 512, and a layer with every input -128, so products of 2^18); ``stride2_pitches_f2`` (IN row pitches of 2, 7 and 0 modulo 16)

The review also found these to hold:

- The F(3x3,2x2) matrices match direct convolution.
- INT8 stride-2 F(2x2) with 2G' equals INT8 direct stride 2 bit for bit on
  random layers with PAD clear and set, partial tiles, widths and heights
  down to 1, nonzero zero-point padding and 1 to 5 channels.
- The forced zeros meet only zero weights, and a band needs exactly
  6*BAND_ROWS + 1 input rows.
- The accumulator holds at most 2^33 and the output transform at most
  2^36.2.
- The phase rows of a step fall in distinct banks at an IN row pitch of 2
  modulo 16.
- The drain takes 3 cycles a tile against at least 4 array cycles.
- The INT8 word pairing of the post-processing holds across strips, row
  segments and odd tile counts.
- An emulation of the FP16 path gave errors near 2^-12 against the bound of
  2^-9.
- On 112x112x64 to 64 the busy cycles are 92,416 against 129,024 in direct
  stride 2 (0.716). The aim of 0.75 holds there partly because direct mode
  leaves part of its last 16-pixel tile idle at a width of 56. Per output
  pixel the ratio is 0.79.

Review of the pruned Winograd-domain weights plan
-------------------------------------------------

The plan for SPARSE layers, whose weights are given as pruned Winograd-domain
sets, was reviewed against the requirements, the whole plan and the interface
specification of the block as built, by working sparse layers through the new
mode step by step.

.. list-table::
   :header-rows: 1
   :widths: 4 36 10 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - 56x56x64 to 64: the dense layer spends 6,650 of its 56,953 cycles before the first tile and after the last (first weight group, first band, last drain and store). None of them shrinks in SPARSE and the larger sets add more, so the layer cannot fall below about 0.57 of the dense cycles, and the first aim of 0.55 could not be met
     - wrong figure
     - the aims are set from that floor: the array busy in at least 90% of cycles from the first to the last tile, and at most 0.62 times the total cycles of the same layer in dense F(2x2)
     - ``make perf-sparse`` (part of ``make perf``): ``measure_sparse_56x56_f2_sparse`` against ``measure_sparse_56x56_f2``, the same data with every pair pruned at the conflict-free IN plane pitch, both figures printed beside the aims
   * - P2
     - sets of 16-bit entries take 2 KiB, 64 beats and about 80 read cycles at 80% ready, longer than any pass. Sparse 7x7x2,048 to 512 in the streaming order would take about 1.5 times the dense cycles, and 14x14x256 to 256 resident about 1.2 times
     - throughput
     - entries are packed as 12-bit values with the select bits apart, 1,664 bytes a set (1.44 times the dense weight bytes). The interface specification states when SPARSE pays, so that software picks the mode per layer
     - ``deep_int8_14x14_256_sparse`` and ``deep_int8_7x7_512_sparse`` in ``make perf-deep``, beside ``deep_int8_14x14_256_f2`` and ``deep_int8_7x7_512_f2`` with the ratio of their cycles
   * - P3
     - SPARSE in the streaming order with KEEP clear, BLOCKS 1 and IN_C 64: a pass needs both planes of its pair in one step, but the chunk holds one plane (IN_PP may even be 0), so the second block overwrites the first or falls outside the region, or the chunk count divides by zero
     - data corruption or hang
     - with SPARSE in the streaming order BLOCKS must be even or at least IB, and check 9 refuses other values
     - ``sparse_invalid_09_blocks1``, ``sparse_invalid_09_blocks3``; ``sparse_stream_chunks`` and ``sparse_stream_keep`` (BLOCKS 2 and 4 at even and odd IB, and odd BLOCKS of at least IB), ``sparse_exact_stream_sparse``
   * - P4
     - 56x56 layer with BAND_ROWS 1: passes of 28 tiles against a set fill of about 35 cycles, so the array is busy in at most about 80% of cycles, while the dense layer is not affected. Widths of 65 to 80 pixels fall short in the same way
     - throughput
     - the interface specification states the batch length that SPARSE needs, and software picks an even BAND_ROWS where tile rows are short
     - ``sparse_band1_56``, whose array-busy figure ``make perf-sparse`` prints
   * - P5
     - a channel with shift 62 or 63 would need 64 or 65 in SPARSE if software added the two places, beyond the 6-bit field
     - limit
     - the post-processing shifts two places further itself, so a parameter record means the same in both modes
     - ``sparse_exact_shifts_sparse`` against ``sparse_exact_shifts`` and its F(2x2) twin (shifts 0, 1 and 57 to 63), ``sparse_shifts`` (shifts 0, 1 and 61 to 63), ``sparse_saturate`` (shifts 61 to 63 with products of 2^62)

The review also found these to hold:

- A dense kernel whose second block of every pair is zero, transformed with
  2G and stored with every select clear, matched direct convolution bit for
  bit in NumPy at shifts 0, 17 and 61, with partial tiles, padding of zero
  point -77 and lanes beyond the channel count.
- The zero-point term ``4 * zp * sum(u)`` over position (1, 1) is exact by
  linearity.
- A product fits 22 bits, the lane sum 27 bits, the accumulator 2^32, the
  output transform 2^35.2 (37 bits) and the sum of position (1, 1) 2^23
  inside its 26-bit register. Clamping the transform's result to 36 bits
  before the correction changes no int32 result. A search over the extreme
  input tiles later bounded the output transform more tightly, at 2^34.9,
  inside 36 bits, so the design has no clamp (see the interface
  specification, Accumulator bound).
- At an IN row pitch of 4 modulo 16 and a plane pitch of 2 modulo 4 the 8
  words of a steady step and the 16 of a first tile fall in distinct banks.
- A band's 1,792 compute cycles hide the next band's load of about 870.
- The select bits travel inside the weight sets, so sparse layers followed
  by dense, FP16 or direct layers without a fence, abort and bus errors add
  no new hazard. ``sparse_mode_changes``, ``sparse_abort_writes``,
  ``sparse_err_weights_decerr`` and ``sparse_reset`` exercise these.
