Polder-NPU microarchitecture
============================

Polder-NPU is built from nine units around three in-order task queues. The
command processor fetches descriptors and hands them to the tiler. The tiler
turns each layer into loads, compute tasks and stores. A scoreboard of ten
region slots lets the load of the next band, the computation of this band and
the store of the previous band run at the same time without one unit touching
data that another still owns. Compute is weight-stationary. A weight set
stays in the array for a whole batch of up to 64 tiles while the tiles stream
through at one a cycle.

.. code-block:: text

    APB4 --> pnp_cmd --descriptor--> pnp_seq (checks, tiler, compute sequencer, scoreboard)
               |  ^                    | loads, stores        | steps, weight requests, jobs
        fetch  v  | beats              v                      v
    AXI4 <--> pnp_dma <-----------> pnp_spad (16 banks, weight and parameter buffers)
                                     | windows     | raw kernels     ^ outputs, residual
                                     v             v                 |
                                   pnp_itx --V--> pnp_mac <--U-- pnp_ktx
                                                    | 128 partial sums a cycle
                                                    v
                                                 pnp_acc --4 pixels x 8 lanes--> pnp_vpu

The shared types live in ``pnp_pkg``: the decoded descriptor, the DMA task,
the array step, the weight request and the drain job and beat. Every unit
connects to its neighbours only through these types, so you can test each
unit alone against models of the others. The behaviour seen at the ports is
given by the interface specification, and the units below produce it.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 12 28 60

   * - Unit
     - Sub-modules
     - Job
   * - ``pnp_cmd``
     - ``pnp_cmd_count64``, ``pnp_cmd_satcount``
     - APB registers, ring fetch with one descriptor prefetched, fence and event waits, completion and error bookkeeping, abort control, counters
   * - ``pnp_dma``
     - ``pnp_dma_walk``, ``pnp_dma_ldrow``, ``pnp_dma_rd``, ``pnp_dma_ldalign``, ``pnp_dma_strow``, ``pnp_dma_stalign``, ``pnp_dma_wr``, ``pnp_dma_spr``, ``pnp_dma_spw``, ``pnp_dma_errq``
     - AXI read engine (16 slots, 8 KiB read buffer, in-order retirement through one byte realigner with pad insertion), write engine (8 slots, staged bursts, strobes), descriptor fetch, error capture
   * - ``pnp_spad``
     - ``pnp_spad_arb``, ``pnp_spad_wbuf``, ``pnp_spad_pbuf``
     - 16 single-ported activation banks with per-bank arbitration, the weight buffer (two halves) and the parameter buffer
   * - ``pnp_seq``
     - ``pnp_seq_check``, ``pnp_seq_tiler``, ``pnp_seq_strip``, ``pnp_seq_payload``, ``pnp_seq_comp``, ``pnp_seq_sb``, ``pnp_seq_mul``
     - descriptor checks and layer geometry, cross-layer region wait, loop nest, task queues, compute sequencer, scoreboard
   * - ``pnp_itx``
     - ``pnp_itx_fetch``, ``pnp_itx_window``, ``pnp_itx_fp``, ``pnp_itx_lane``
     - column-window line buffer, im2col windows, B^T d B in INT8 and FP16, lane masking
   * - ``pnp_ktx``
     - ``pnp_ktx_set``, ``pnp_ktx_fp``, ``pnp_ktx_lane``, ``pnp_ktx_sum``, ``pnp_ktx_add``
     - weight-set extraction, (2G) g (2G)^T in INT8 and G g G^T in FP16, shadow-set writes, weight sums for the zero-point term
   * - ``pnp_mac``
     - ``pnp_mac_group``, ``pnp_mac_cell``
     - 16 groups of 8x8 multipliers with two stages, double-buffered weight registers, INT8 adder trees and FP16 fused dot products
   * - ``pnp_acc``
     - ``pnp_acc_update``, ``pnp_acc_intx``, ``pnp_acc_fpx``, ``pnp_acc_fsum``
     - two accumulator buffers with one read-modify-write a cycle, drain, A^T M A in INT8 and FP32
   * - ``pnp_vpu``
     - ``pnp_vpu_bq``, ``pnp_vpu_ctx``, ``pnp_vpu_lane``, ``pnp_vpu_fp_lane``, ``pnp_vpu_pack``, ``pnp_vpu_pool``, ``pnp_vpu_oq``
     - zero-point term, bias, requantization, residual, activation, output zero point, pooling, writes to the OUT region

Common blocks sit beside the units: the FIFO ``pnp_fifo``, the FP32 adder,
multiplier and normalize-and-round stage (``pnp_fp_add``, ``pnp_fp_mul``,
``pnp_fp_norm``, with helpers in ``pnp_fp_pkg``), the carry-select adder
``pnp_csel_add``, the carry-save tree ``pnp_csa`` and the RAM wrappers.

Flow of one layer
-----------------

The command processor hands a decoded descriptor to the sequencer once its
fence and event waits are met. The sequencer checks it and works out the
layer's geometry, then holds it until the region wait lets it start (see
Layers in flight). The tiler then walks the loop nest of the interface
specification and pushes tasks into three queues:

- loads for the DMA read engine: input bands with their padding box,
  residual bands, weight groups or chunks, parameter records, and in the
  streaming order with KEEP clear the batch's input rows of each chunk;
- compute tasks, each one batch, one output block and one chunk of input
  blocks;
- stores for the DMA write engine: the band's output box, clipped to the
  image.

The compute sequencer takes each compute task and issues a weight request to
the kernel transform for every pass, and a step to the input transform for
every tile of a pass, with idle steps that pad short passes. It sends one
drain job per accumulation to the accumulator, which hands it to the
post-processing with the first beat of the drain.

The head of each queue waits on the scoreboard until its slots are in the
right state. The load of band b+1 fills IN[(b+1) mod 2] while band b computes
from IN[b mod 2] and the store of band b-1 reads OUT[(b-1) mod 2].

Scoreboard
----------

.. list-table:: Slots
   :header-rows: 1

   * - Slots
     - States in order
   * - IN0, IN1, RES0, RES1, WGT0, WGT1, PAR0, PAR1
     - FREE, DMA (loading), READY, USER (compute; post-processing for RES and PAR), FREE after the last task that uses it
   * - OUT0, OUT1
     - FREE, USER (drain writes), READY (full) after the last drain write of the band, DMA (storing), FREE after the store's last scratchpad read

An IN slot with a band's whole input (the resident order, and the streaming
order with KEEP) serves every task of the band. The band's first task claims
it from READY, the later ones find it in USER, and the retire of the band's
last task frees it. With KEEP clear each chunk's input rows have their own IN
slot, which its one task claims and frees. In the streaming order the
chunks' weights alternate between WGT0 and WGT1, so the next chunk's weights,
also those of the next output block's first chunk, load while the current
chunk computes. Balanced chunk sizes keep that load shorter than the
computation it hides behind.

The parameter halves have their own slots. In the resident order a group's
parameters are freed after the group's last drain. In the streaming order
each output block's parameters alternate between the halves and are freed
after that block's drain. A load of the next block's parameters therefore
never overwrites records that a drain still reads.

Each queue is in order and the tiler emits tasks in program order with one
band of lookahead, so every wait is on a task that is earlier in another
queue, and the queues cannot deadlock.

Layers in flight
----------------

The sequencer keeps a table of up to four started layers, each with the
scratchpad extents of its six regions and two resident tensors, and retires
them in ring order as their last stores complete. A checked layer is
compared with every layer in the table, one entry a cycle. If any of its
extents overlaps an extent of a layer in the table, it waits until that
layer has left the table, which is when the layer has completed. This is
stricter than the interface specification's region wait requires, and costs
overlap at such layer boundaries. Each extent is the one that the
descriptor checks size, so a streaming input with KEEP counts with all its IB
planes.

Compute pipeline
----------------

.. code-block:: text

   seq --step--> itx (fetch, window, B^T d B) --V + step--> mac (2 stages, tree) --P + step--> acc (RMW)
    |                                                          ^
    +--weight request--> ktx (read, transform) --shadow set----+

The kernel transform fills the shadow weight set of every group while the
active set serves the current pass. The first step of the next pass carries
the swap, so a weight register changes exactly at the tile boundary in each
pipeline stage. The array has a fixed latency (``MAC_LAT``), and the
accumulator does one read-modify-write of one row (16 positions by 8 lanes) a
cycle. Two steps to one row are at least ``ACC_RMW_LAT`` steps apart, which
the sequencer guarantees by padding short passes with idle steps.

When the last step of an accumulation has been written, the buffer drains
one row a cycle while the other buffer accumulates. In direct modes a row is
16 pixels and gives four beats of 4 pixels by 8 lanes. In F(2x2) a row is one
tile, and the output transform gives one beat of 2x2 pixels. The
post-processing takes one beat a cycle. If a drain is still running when the
other buffer completes, the sequencer holds the next accumulation's first
step.

FP16 datapath
-------------

An FP16 step holds the array for four cycles. The input transform copies the
whole window, then feeds two lanes a cycle through two exact transform lanes,
whose results are rounded once to FP32, so V is complete at the end of the
step. F(4x4) fetches its 6x6 window in three beats, reuses the two columns
that neighbouring tiles share, and delivers the round's 16 positions (4 in
round 2, where the other groups carry +0). The kernel transform forms each
element of G g G^T exactly from its nonzero terms and rounds it once to FP32.

In the array each group works as 2 output channels by 8 lanes. Four 12x12
cells in unsigned mode form one 24x24 significand multiplier, and the eight
products of a channel go through one fused sum with three guard bits and a
jammed sticky bit, rounded once to FP32 in the shared normalize-and-round
stage. The array collects the eight
channels of a step and hands the accumulator one row, as in INT8.

The accumulator adds FP32 dot products with one rounding per update. In
F(4x4) a batch has 16 tiles, and tile t of round r uses row ``16*r + t``, so
write or add stays a per-row decision. The FP32 output transform is a fused
sum per output pixel, eight channels a cycle, one pixel a beat. Direct FP16
modes send the accumulator values through the same path as single terms.

At a change of format between consecutive layers the sequencer holds the
first step of the new format until every step of the old one has left the
array, so the two latencies never meet at the accumulator.

Stride-2 Winograd
-----------------

A stride-2 3x3 layer in MODE 1 runs as four stride-1 convolutions, one on
each polyphase component of its input, each with a sub-kernel of at most 2x2
computed with F(3x3,2x2). A 3x3 output tile still has 16 positions, so the
array groups, the accumulator rows and the 64-tile batch are used exactly as
in F(2x2). Each block pair takes four passes, one per phase, each with its
own weight set and the whole batch. To the accumulator a phase pass is one
more pass into the same rows, like the next input block, so the first pass
that reaches a row writes it and the read-modify-write padding of short
passes applies unchanged. The interface specification gives the phase
tiles, the sub-kernels, the matrices, the effective image and the numerics.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Unit
     - Change
   * - ``pnp_seq``
     - checks 3 and 5 as changed, layer geometry with 3x3 tiles, the effective image as the image width and height of the input load tasks, and four phase passes per block pair in both loop orders. Each step carries ``round`` = phase with ``ix = 6*tj`` and ``iy = 6*ti``, each weight request ``round`` = phase with ``tap`` 0, and each drain job ``stride2``
   * - ``pnp_dma``
     - none, because the effective image reaches it as the task's image size, and pixels beyond it are padded like pixels outside the image
   * - ``pnp_itx``
     - phase-tile fetch of every second row and pixel (three new phase columns a tile after the first of a tile row), the forced zeros, and B'^T d B' in both formats. In INT8 a phase takes only the pixel of its own column parity from each word
   * - ``pnp_ktx``
     - reads the pair's raw block again for every phase pass, picks the phase's taps, fills the 2x2 sub-kernel with padding taps, and forms (2G') g (2G')^T or G' g G'^T. The weight sum runs over the four passes of a pair, each adding its own taps. The weight buffer layout does not change
   * - ``pnp_mac``
     - none, because transformed weights of 11 bits and inputs of 10 bits fit the 12x12 cells
   * - ``pnp_acc``
     - A'^T M A' in INT8 and FP32. A tile drains as three row beats of three pixels (``data[0..2]``, ``data[3]`` zero, ``quad`` clear) in INT8, and as nine one-pixel beats, row by row, in FP16
   * - ``pnp_vpu``
     - takes a job with ``mode == MODE_WINO2 && stride2`` as stride-2, packs three-pixel rows into INT8 word pairs across neighbouring tiles (holding the third pixel of a tile at an even tile column), writes a padded word after an odd last tile, and reads residual words whole

A tile takes four array cycles per block pair in INT8 and drains in three,
and sixteen against nine in FP16, so the drain never holds the array. The input
transform reads every second row of the IN region, which is why the
specification's conflict-free IN row pitch for this mode differs from the
other Winograd modes.

The kernel transform needs at least 9 cycles to read the raw block of each
phase pass, and an INT8 set takes 16 cycles to fill. Shorter passes run at
the pace of the weight sets, so layers with an output of 9x9 or smaller gain
little over direct stride 2, and the specification leaves their mode to
software. The swap adds to each fill (see Known issues, Short passes), so
the 14x14x512-to-7x7x512 layer of ``make perf-deep`` keeps the array busy in
36.00% of cycles, 9 of every 25.

Per 3x3 tile and block pair the array takes 4 steps (4 cycles in INT8),
against 9 taps over 16-pixel tiles in direct stride 2, about 5.06 cycles for
9 pixels. On 112x112x64-to-64 INT8 with padding (56x56 output, 19x19 tiles)
that counts 92,416 busy cycles against 129,024 in direct stride 2, or
0.716. The aims for that layer, at the memory model of the main throughput
target, are the array busy in at least 85% of cycles from first to last tile
and at most 0.75 times the cycles of direct stride 2. The per-pixel ratio is
0.79, and the layer gains on it because direct mode leaves half of the last
16-pixel tile of each 56-pixel row idle. ``make perf`` runs that layer in
both modes and in FP16.

Sparse Winograd-domain weights
------------------------------

A layer with SPARSE is an INT8 F(2x2) layer whose weights arrive already
transformed and pruned, so that in each position, output lane and input
lane only one block of a pair of input blocks carries a weight. Each cell
keeps a select bit beside its weight and takes V of its lane from one of the
two blocks, so one pass covers a pair and an output block takes NP passes
instead of IB. Tiles, batches, bands, strips and both loop orders are those
of dense F(2x2).

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Unit
     - Change
   * - ``pnp_seq``
     - checks 2, 3, 9 and 12 as changed, 52-word sets in the weight group and chunk sizes, streaming chunks of whole pairs, one pass per pair. Each step carries ``sparse``, ``pair_base`` and ``pair_mask`` for block 2j + 1 beside ``plane_base`` and ``lane_mask`` of block 2j, each weight request ``sparse`` and ``pair_mask``, and each drain job ``sparse``
   * - ``pnp_itx``
     - reads the window from both planes of the pair, new columns only, and forms B^T d B for 16 channels a step. Block 2j + 1 leaves on ``o_v_pair``. A step whose ``pair_mask`` is zero reads nothing from the second plane
   * - ``pnp_ktx``
     - reads a set's 52 words two a cycle, sign-extends the values into group p's shadow set for position p and writes the select bits beside them on ``o_wset_sel``, with no transform. The weight sum adds the values of position (1, 1) whose selected lane lies inside the channel count
   * - ``pnp_mac``
     - a select bit per cell in the shadow and the active set, and a 2:1 multiplexer that picks V of block 2j or 2j + 1 in the register stage in front of the multiplier
   * - ``pnp_acc``
     - A^T M A without the division by 4 and without a clamp, which fits 36 bits signed for every legal layer
   * - ``pnp_vpu``
     - the correction term times four and two more places of shift
   * - ``pnp_cmd``, ``pnp_dma``, ``pnp_spad``
     - none. The descriptor bit is decoded with the rest, and a set is loaded like any weight block

The input transform's 16 ports already cover a sparse step, which reads 8
words and 16 at the first tile of a tile row. The specification gives the
IN pitches that keep those words in distinct banks.

Post-processing
---------------

The post-processing takes drain beats in job order. Each of its two job
contexts holds the parameter records of one drain job's output block and its
zero-point term (the bias minus ZP_IN times the weight sum), which it sets up
while the job before still drains. For a sparse job the context holds four
times that term and adds two to every requantization shift, so the lanes run
sparse, dense and FP16 beats back to back without telling them apart. A beat waits in the beat queue until its
context is ready and its residual words have been read from the RES region.
The residual scale and the leaky slope are the same for every beat of a
layer. Each FP16 lane therefore unpacks them, with the scale, into registers
of its own a cycle ahead of their multipliers, whose first stage only picks
multiples of the prepared operand.

Both formats run through lanes of the same depth (19 cycles), so words reach
the output queue in beat order. In the FP16 lanes and the FP16 pooling every
FP32 adder and multiplier normalizes its result in one stage and rounds it in
the next, and the INT8 lanes wait one cycle at their end to match. Each INT8
lane forms its requantization, residual and leaky-slope products from pieces
of 16 (residual 9) by 8 bits in one stage and joins them in the next, and its
wide sums are carry-select adders (``pnp_csel_add``), as are those of the
FP32 multiplier and adder, the FP16 input transform, the rounding of the FP16
kernel transform, the accumulator's FP32 sum, the descriptor check's region
extents and the tiler's chunk and output group address steps. Synthesis otherwise builds such
a sum as a ripple chain where a unit's own timing leaves room, and the timing
of the whole design then fails it. The accumulator's
adders normalize and round in a single stage. A beat of the other format
still waits until the lanes and both packers are empty, because FP16 pooling
takes longer than INT8 packing.

A stride-2 F(2x2) INT8 beat is one row of a 3x3 tile, three pixels from
x = 3*tj, so a tile at an even tile column starts on an even pixel and the
next tile on an odd one. The packer writes the first two pixels of an even
tile as one word and puts the third into a delay line of three beats. The
same row of the next tile takes it from there to complete its first word,
and its second and third pixels form its second word. When the even tile is
the last of its row (x equals 3*(tile_cols - 1)), its third pixel is written
at once, with whatever the fourth lane pixel holds as the upper pixel. The
residual words of such a beat are the two that hold x to x + 2. For an odd x
the beat queue moves them down by half a word as it registers them, so the
lanes find pixel p in half p in both cases. Neither step adds logic to the
lanes.

Scratchpad
----------

Each of the 16 activation banks grants one access a cycle. Requesters
present per-lane requests with a word address. The grant is combinational
and read data arrives a fixed two cycles later. At each bank, lanes that have
lost 8 cycles in a row win first, whichever unit they belong to, then the
input transform's lanes, then the others. Within a class the lane that has
waited longest wins, then the lowest lane number (input transform,
post-processing writes, residual reads, DMA writes, DMA reads). Every lane
therefore waits at most 35 cycles in a row. The order of every pair of lanes
is held in registers, and an aged lane's bank is taken from its held request,
so the input transform's grants depend only on its own requests.

The weight buffer has one bank pair per half. The DMA writes one half while
the kernel transform reads two consecutive words of the other. The
parameter buffer is a one-read one-write memory per half.

All memories sit behind ``pnp_ram_1p`` and ``pnp_ram_2p``, whose behavioural
models are used in simulation. Synthesis maps them to the ASAP7 macros.

DMA
---

The read engine takes descriptor fetches ahead of load tasks. A load task
passes through a row walker, a row splitter, the burst generator and the read
slots, and its data comes back through the byte realigner.

The row walker emits one row of the box a cycle. The row splitter works out
which beats of memory each row needs and decides, one row ahead, whether the
next row shares the current burst under the rules of the interface
specification (Load bursts). It queues each row twice, as a burst entry for
the generator and as a compact entry of 12 bits (shift, gap, reuse and flags)
for the realigner. The realigner's queue holds 256 rows, so that rows of 56
bytes still keep all 16 read slots busy. The splitter hands a row on only
when it knows the next one, and a burst serves at most 16 rows of the walk,
so the rows of the burst still open never fill the realigner's queue. A
marker entry closes a burst that pad rows leave open.

The generator cuts each row at 512-byte block ends and adds a joining row to
the open burst. A closed burst takes one of 16 read slots of 512 bytes at
issue, and its ARID is the slot number, so the slave may answer in any order
and interleave beats. A burst of a dropped descriptor takes its slot without
an AR and retires at once with undefined data, so the realigner still gets
every beat its rows expect.

Completed bursts retire in issue order, one beat a cycle, through one byte
realigner. It rebuilds each row's scratchpad address and beat range from the
task, drops the gap beats in front of a joining row (one cycle for up to two
beats) and takes a shared first beat from the row before when both rows are
in one burst. A row that starts a burst of its own reads its first beat
there, even when the row before ended in the same beat. A held beat per
source lets the first chunk of a row take two beats, so rows follow each
other without an idle cycle. The realigner writes one chunk of two
scratchpad words a cycle, with pad pixels for columns and rows outside the
image. A row whose beats outnumber its chunks costs one more cycle, because
the read buffer delivers one beat a cycle.

The write engine reads whole words from the OUT region, shifts them to the
destination bytes and stages a burst before it issues AW, so W never waits on
the scratchpad once a burst is issued. Errors from both engines pass through
one queue, the read error first when both arrive in one cycle.

Errors, abort and reset
-----------------------

The DMA reports each SLVERR or DECERR with the descriptor index of its task.
The command processor keeps the error of the oldest failing descriptor and
drives a drop index. Units issue nothing more for that descriptor or any
younger one, finish what they issued, and report idle. Once every older
descriptor has completed, the command processor halts and pulses a clear
that returns queues, scoreboard and pipelines to their reset state. Abort
uses the same drain and clear for every descriptor.

On a drop, the compute sequencer still finishes an accumulation that it has
begun, and the DMA still takes that accumulation's loads. An abort leaves such
an accumulation unfinished, because the DMA takes no task while the abort runs.
Its accumulator buffer and drain job then wait for the clear.

There is one clock and one synchronous reset. The AXI port is reset with the
block, and the top level holds PREADY and every AXI valid and ready output
low while the reset input is low.
