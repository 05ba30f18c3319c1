Polder-NPU interface specification
==================================

Polder-NPU runs one convolution layer per descriptor. You write descriptors
into a ring in memory, program the ring over APB and advance its producer
index. The block fetches each descriptor over its AXI4 master port, loads the
layer's inputs, weights and parameters into on-chip buffers, computes, and
writes the outputs back to memory or into its scratchpad. Loads, computation
and stores of neighbouring bands and layers overlap, and the block orders
them so that no unit uses data that another unit has not finished with.

Everything that is seen at the ports and registers is specified here, and
verification works from this specification. Where two requests can meet on one
register or resource, the outcome, or that the order is free, is given under
Where requests meet.

Ports and clocking
------------------

The block has one clock, ``i_clk``, and one synchronous active-low reset,
``i_rst_n``. Every input is sampled and every output is driven on the rising
edge of ``i_clk``. The target clock is 400 MHz.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - clock
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low (see Reset)
   * - ``i_apb_psel``, ``i_apb_penable``, ``i_apb_pwrite``
     - in
     - 1 each
     - APB4 slave control
   * - ``i_apb_paddr``
     - in
     - 12
     - byte address, bits 1:0 ignored
   * - ``i_apb_pwdata``
     - in
     - 32
     - write data
   * - ``i_apb_pstrb``
     - in
     - 4
     - byte strobes of a write
   * - ``i_apb_pprot``
     - in
     - 3
     - ignored
   * - ``o_apb_prdata``
     - out
     - 32
     - read data
   * - ``o_apb_pready``, ``o_apb_pslverr``
     - out
     - 1 each
     - ready and error
   * - ``o_axi_*``, ``i_axi_*``
     - 
     - 
     - AXI4 master (table below)
   * - ``o_irq_done``
     - out
     - 1
     - level interrupt for completions and aborts (see Interrupts)
   * - ``o_irq_error``
     - out
     - 1
     - level interrupt for an error halt

.. list-table:: AXI4 master signals
   :header-rows: 1

   * - Channel
     - Signals
     - Notes
   * - write address
     - ``o_axi_awid`` (4), ``o_axi_awaddr`` (40), ``o_axi_awlen`` (8), ``o_axi_awsize`` (3), ``o_axi_awburst`` (2), ``o_axi_awlock``, ``o_axi_awcache`` (4), ``o_axi_awprot`` (3), ``o_axi_awvalid``, ``i_axi_awready``
     - 
   * - write data
     - ``o_axi_wdata`` (256), ``o_axi_wstrb`` (32), ``o_axi_wlast``, ``o_axi_wvalid``, ``i_axi_wready``
     - 
   * - write response
     - ``i_axi_bid`` (4), ``i_axi_bresp`` (2), ``i_axi_bvalid``, ``o_axi_bready``
     - 
   * - read address
     - ``o_axi_arid`` (4), ``o_axi_araddr`` (40), ``o_axi_arlen`` (8), ``o_axi_arsize`` (3), ``o_axi_arburst`` (2), ``o_axi_arlock``, ``o_axi_arcache`` (4), ``o_axi_arprot`` (3), ``o_axi_arvalid``, ``i_axi_arready``
     - 
   * - read data
     - ``i_axi_rid`` (4), ``i_axi_rdata`` (256), ``i_axi_rresp`` (2), ``i_axi_rlast``, ``i_axi_rvalid``, ``o_axi_rready``
     - 

There are no QoS, region or user signals. AXI4 master describes the bursts.

Running layers
--------------

To run layers, you:

#. set RING_BASE_LO, RING_BASE_HI and RING_SIZE while CTRL.ENABLE is clear,
#. write one descriptor per layer into the ring, from the entry at PROD_IDX
   onwards,
#. set CTRL.ENABLE and write PROD_IDX to the index after the last new entry,
#. wait for ``o_irq_done`` (with the IRQ flag set in the last descriptor), or
   poll CONS_IDX.

The block fetches the descriptors in ring order and runs them one after
another. It starts a layer before the previous one has finished where their
scratchpad regions allow it. You can queue further descriptors at any time
by writing them behind PROD_IDX and advancing it again.

Descriptor ring
~~~~~~~~~~~~~~~

The ring holds 2^RING_SIZE descriptors of 128 bytes at RING_BASE, so entry
``i`` is at ``RING_BASE + 128*i``. The ring is empty when PROD_IDX equals
CONS_IDX, and it holds at most 2^RING_SIZE - 1 descriptors. PROD_IDX must
only move forward, over entries that you have written, and never past the
free entries of the ring. Reset sets both indices to zero.

The block fetches each descriptor with one 4-beat burst and prefetches the
next while the current one runs. It works from the copy it fetched, so a
change to a ring entry after its fetch has started has no effect. While
CTRL.ENABLE is clear the block starts no new fetch. A descriptor that is
already fetched, or whose fetch the block has begun, still runs, as does
every descriptor that runs already. After the write that clears ENABLE, at
most one fetch can still appear on the AR channel.

A descriptor completes when every one of its stores has been acknowledged
(the last B response, or the last scratchpad write for a store into the
scratchpad). Descriptors complete in ring order. At the completion CONS_IDX
advances past the descriptor, and IRQ_STATUS.DONE is set in the same cycle if
its IRQ flag is set.

Fence and events
~~~~~~~~~~~~~~~~

The block orders its own memory accesses only through the fence. A
descriptor with FENCE set starts no task until every older descriptor has
completed, write responses included. You must set FENCE when a layer reads
memory that an earlier layer writes. A layer that reads a resident tensor
needs no FENCE (see Resident tensors).

Event flags synchronise layers with software or with each other. A
descriptor whose EVENT_WAIT mask is not zero starts no task until all flags
of the mask are set. It clears (consumes) them in the cycle it starts. When
it completes, it sets the flags of its EVENT_SET mask. A descriptor that is
aborted or fails sets no flags, and the flags it consumed stay clear. The
wait is checked after the fence, which STATUS.FENCE_WAIT and
STATUS.EVENT_WAIT show.

Interrupts
~~~~~~~~~~

``o_irq_done`` is ``(DONE & DONE_EN) | (ABORT_DONE & ABORT_DONE_EN)`` and
``o_irq_error`` is ``ERROR & ERROR_EN``, from IRQ_STATUS and IRQ_ENABLE, in
every cycle. Both are levels. To clear them, write ones to IRQ_STATUS.

APB registers
-------------

The APB4 slave answers every access with zero wait states, so
``o_apb_pready`` is high in the access phase. A write takes effect at the end
of its access phase. A read returns the value that the register holds in the
cycle of its setup phase. An update that takes effect at the end of that
cycle is therefore seen only by the next read. A read of CYCLE_LO or
MAC_BUSY_LO captures the upper half of the counter in that same cycle.

An access to an address not listed below completes with ``o_apb_pslverr``
high, reads as zero and changes nothing. A write to a read-only register or
field is ignored without an error. A write applies only the bytes whose
``i_apb_pstrb`` bit is set. Reserved bits read as zero.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ID
     - RO
     - 0x504E5031
     - block identifier
   * - 0x004
     - CTRL
     - RW
     - 0
     - control bits (table below)
   * - 0x008
     - STATUS
     - RO
     - 0
     - status bits (table below)
   * - 0x00C
     - RING_BASE_LO
     - RW
     - 0
     - [31:7] ring base address bits 31:7; bits 6:0 read as zero
   * - 0x010
     - RING_BASE_HI
     - RW
     - 0
     - [7:0] ring base address bits 39:32
   * - 0x014
     - RING_SIZE
     - RW
     - 0
     - [3:0] log2 of the number of entries, 0 to 12; a write of 13 to 15 stores 12
   * - 0x018
     - PROD_IDX
     - RW
     - 0
     - [11:0] index of the next entry that you will fill; a written value is masked to the ring size
   * - 0x01C
     - CONS_IDX
     - RO
     - 0
     - [11:0] index of the oldest descriptor not yet completed
   * - 0x020
     - IRQ_STATUS
     - W1C
     - 0
     - interrupt status bits (table below)
   * - 0x024
     - IRQ_ENABLE
     - RW
     - 0
     - [2:0] enables of the IRQ_STATUS bits, in the same positions
   * - 0x028
     - EVENT
     - RO
     - 0
     - [7:0] event flags
   * - 0x02C
     - EVENT_SET
     - WO
     - 
     - [7:0] ones set the matching event flags; reads as zero
   * - 0x030
     - EVENT_CLR
     - WO
     - 
     - [7:0] ones clear the matching event flags; reads as zero
   * - 0x040
     - ERR_CODE
     - RO
     - 0
     - [3:0] error code (see Errors); [15:8] failed check of an invalid descriptor
   * - 0x044
     - ERR_INDEX
     - RO
     - 0
     - [11:0] ring index of the failing descriptor
   * - 0x048
     - ERR_ADDR_LO
     - RO
     - 0
     - address bits 31:0, the failing burst's AxADDR or the descriptor's address for an invalid descriptor
   * - 0x04C
     - ERR_ADDR_HI
     - RO
     - 0
     - [7:0] address bits 39:32
   * - 0x050
     - CYCLE_LO
     - RO
     - 0
     - bits 31:0 of the count of cycles with STATUS.BUSY set
   * - 0x054
     - CYCLE_HI
     - RO
     - 0
     - bits 63:32 of that count, captured by the last CYCLE_LO read
   * - 0x058
     - MAC_BUSY_LO
     - RO
     - 0
     - bits 31:0 of the count of cycles in which the MAC array works on a tile step; an FP16 step counts four cycles, a SPARSE step, which serves a pair of input blocks, one, and an idle step none
   * - 0x05C
     - MAC_BUSY_HI
     - RO
     - 0
     - bits 63:32 of that count, captured by the last MAC_BUSY_LO read
   * - 0x060
     - STALL_LOAD
     - RO
     - 0
     - cycles in which the next compute task waits for a load (32 bits, saturating)
   * - 0x064
     - STALL_STORE
     - RO
     - 0
     - cycles in which compute waits for an output slot or an accumulator buffer (saturating)
   * - 0x068
     - STALL_AR
     - RO
     - 0
     - cycles with ARVALID high and ARREADY low (saturating)
   * - 0x06C
     - STALL_W
     - RO
     - 0
     - cycles with WVALID high and WREADY low (saturating)

.. list-table:: CTRL bits
   :header-rows: 1

   * - Bit
     - Name
     - Access
     - Meaning
   * - 0
     - ENABLE
     - RW
     - fetch descriptors while set
   * - 1
     - ABORT
     - W1, reads 0
     - start an abort (see Abort)
   * - 2
     - ERR_CLEAR
     - W1, reads 0
     - leave an error halt and resume at CONS_IDX (see Errors)
   * - 3
     - CNT_CLEAR
     - W1, reads 0
     - zero every counter, and the captured CYCLE_HI and MAC_BUSY_HI

Every write of CTRL byte 0 writes ENABLE as well, so keep ENABLE set in a
write of ABORT, ERR_CLEAR or CNT_CLEAR if the block is to go on fetching.

.. list-table:: STATUS bits
   :header-rows: 1

   * - Bit
     - Name
     - Set while
   * - 0
     - BUSY
     - a descriptor is fetched, waiting, running or draining, or a burst is outstanding. BUSY is clear while the engine is halted, because nothing is in flight then
   * - 1
     - HALTED
     - the engine is stopped by an error
   * - 2
     - ABORTING
     - an abort runs
   * - 3
     - FENCE_WAIT
     - the next descriptor waits on its fence
   * - 4
     - EVENT_WAIT
     - the next descriptor has passed its fence and waits on events

.. list-table:: IRQ_STATUS bits
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - DONE
     - a descriptor with its IRQ flag completes
   * - 1
     - ERROR
     - an error halts the engine
   * - 2
     - ABORT_DONE
     - an abort finishes

The writes of RING_BASE_LO, RING_BASE_HI and RING_SIZE are ignored while
CTRL.ENABLE or STATUS.BUSY is set. A write of RING_SIZE leaves PROD_IDX and
CONS_IDX as they are, so change it only while both indices are below the new
number of entries, as they are after reset.

Descriptor format
-----------------

A descriptor is 32 little-endian 32-bit words. Write reserved bits as
zero. The register header carries the same layout for software.

.. list-table:: Descriptor words
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - [3:0]
     - MODE
     - 0 direct 3x3, 1 Winograd F(2x2,3x3), 2 Winograd F(4x4,3x3), 3 depthwise 3x3, 4 1x1, 5 matrix multiply
   * - 0
     - [4]
     - FMT
     - 0 INT8, 1 FP16; the output has the same format
   * - 0
     - [5]
     - STRIDE2
     - stride 2 in both directions
   * - 0
     - [6]
     - PAD
     - one pixel of padding on each side (3x3 modes)
   * - 0
     - [7]
     - KEEP
     - keep the input band in the streaming order (see Scratchpad)
   * - 0
     - [9:8]
     - ACT
     - 0 none, 1 ReLU, 2 ReLU6, 3 leaky ReLU
   * - 0
     - [11:10]
     - POOL
     - 0 none, 1 2x2 max, 2 2x2 average
   * - 0
     - [12]
     - RES
     - add the residual tensor
   * - 0
     - [13]
     - STREAM
     - streaming loop order
   * - 0
     - [14]
     - SRC_SPAD
     - the input tensor is in the scratchpad
   * - 0
     - [15]
     - DST_SPAD
     - the output tensor goes to the scratchpad
   * - 0
     - [16]
     - IRQ
     - set IRQ_STATUS.DONE on completion
   * - 0
     - [17]
     - FENCE
     - wait for every older descriptor to complete
   * - 0
     - [18]
     - SPARSE
     - INT8 F(2x2) weights given as pruned Winograd-domain sets (see Sparse Winograd-domain weights)
   * - 1
     - [15:0], [31:16]
     - IN_W, IN_H
     - input width and height in pixels, 1 to 4,096
   * - 2
     - [15:0], [31:16]
     - IN_C, OUT_C
     - input and output channels, 1 to 8,192
   * - 3
     - [7:0]
     - BAND_ROWS
     - output tile rows per band, at least 1
   * - 3
     - [15:8]
     - BLOCKS
     - output blocks per weight group (resident order, 1 to 32) or input blocks per chunk (streaming order), at least 1
   * - 3
     - [23:16], [31:24]
     - EVENT_WAIT, EVENT_SET
     - event masks
   * - 4, 5
     - [31:0], [7:0]
     - IN_ADDR
     - input tensor address (40 bits)
   * - 6, 7
     - 
     - IN_ROW_PITCH, IN_PLANE_PITCH
     - input pitches in bytes
   * - 8, 9
     - [31:0], [7:0]
     - OUT_ADDR
     - output tensor address
   * - 10, 11
     - 
     - OUT_ROW_PITCH, OUT_PLANE_PITCH
     - output pitches in bytes
   * - 12, 13
     - [31:0], [7:0]
     - RES_ADDR
     - residual tensor address
   * - 14, 15
     - 
     - RES_ROW_PITCH, RES_PLANE_PITCH
     - residual pitches in bytes
   * - 16, 17
     - [31:0], [7:0]
     - WGT_ADDR
     - weight array address
   * - 18, 19
     - [31:0], [7:0]
     - PAR_ADDR
     - parameter record array address
   * - 20
     - [7:0], [15:8], [23:16]
     - ZP_IN, ZP_OUT, ZP_RES
     - INT8 zero points, signed
   * - 21
     - [31:0]
     - RES_MULT
     - residual multiplier, signed
   * - 22
     - [5:0]
     - RES_SHIFT
     - residual shift, 0 to 63
   * - 22
     - [13:8]
     - LEAKY_SHIFT
     - leaky ReLU shift, 0 to 63
   * - 22
     - [31:16]
     - LEAKY_MULT
     - leaky ReLU multiplier, signed
   * - 23
     - [15:0]
     - RELU6_MAX
     - INT8 ReLU6 clip level before ZP_OUT, signed
   * - 23
     - [31:16]
     - STRIP_TILES
     - column strip width in output tile columns, even; 0 for the whole width
   * - 24
     - [31:0]
     - FP_LEAKY
     - FP16 layers: leaky ReLU slope, FP32
   * - 25
     - [31:0]
     - FP_RES_SCALE
     - FP16 layers: residual scale, FP32
   * - 26
     - [15:0], [31:16]
     - IN_BASE0, IN_BASE1
     - scratchpad word addresses of the IN regions
   * - 27
     - [15:0], [31:16]
     - IN_RP, IN_PP
     - IN row and plane pitch in words
   * - 28
     - [15:0], [31:16]
     - RES_BASE0, RES_BASE1
     - RES regions
   * - 29
     - [15:0], [31:16]
     - RES_RP, RES_PP
     - RES pitches in words
   * - 30
     - [15:0], [31:16]
     - OUT_BASE0, OUT_BASE1
     - OUT regions
   * - 31
     - [15:0], [31:16]
     - OUT_RP, OUT_PP
     - OUT pitches in words

With SRC_SPAD set, IN_ADDR[19:0] is the scratchpad byte address of the input
tensor, and IN_ROW_PITCH and IN_PLANE_PITCH are scratchpad byte pitches. All
three must be multiples of 16. DST_SPAD does the same for OUT_ADDR and the
OUT pitches. Bits 39:20 of either address are ignored. Such a tensor has the
memory layout of Activations (see Resident tensors).

Derived sizes
~~~~~~~~~~~~~

The sizes below follow from the descriptor and are used throughout this
document. The kernel size K is 3 in the 3x3 modes (direct, both Winograd
modes, depthwise) and 1 in 1x1 and matrix multiply. The direct modes are the
modes with 16 x 1 tiles: direct 3x3, depthwise, 1x1 and matrix multiply. S is
2 with STRIDE2, else 1, and P is 1 with PAD, else 0. Stride-2 F(2x2) is MODE
1 with STRIDE2 set, and F(2x2) alone means MODE 1 with STRIDE2 clear.

.. list-table:: Derived sizes
   :header-rows: 1

   * - Name
     - Value
   * - OUT_W, OUT_H
     - floor((IN_W + 2P - K)/S) + 1, likewise for the height
   * - IB, OB
     - ceil(IN_C/8), ceil(OUT_C/8) channel blocks
   * - TW x TH
     - tile: 16 x 1 in direct, depthwise, 1x1 and matrix multiply; 2 x 2 in F(2x2); 3 x 3 in stride-2 F(2x2); 4 x 4 in F(4x4)
   * - TC, TR
     - ceil(OUT_W/TW) tile columns and ceil(OUT_H/TH) tile rows. With pooling TR is ceil(2*PH/TH), the tile rows that pooling windows use
   * - ST
     - strip width in tile columns: STRIP_TILES, or TC when STRIP_TILES is 0 or at least TC
   * - PW, PH
     - pooled size floor(OUT_W/2) x floor(OUT_H/2)
   * - pair bytes
     - bytes of one (output block, input block) weight block: 576 (3x3 INT8), 64 (1x1 INT8), 96 (depthwise INT8); 1,152, 128 and 160 in FP16
   * - NP
     - ceil(IB/2) pairs of input blocks, used with SPARSE
   * - band input rows
     - (BAND_ROWS*TH - 1)*S + K, which is 6*BAND_ROWS + 1 in stride-2 F(2x2)
   * - band input columns
     - (ST*TW - 1)*S + K, which is 6*ST + 1 in stride-2 F(2x2)
   * - EW, EH
     - effective image width and height: min(IN_W, 2*OUT_W + 1 - P) and min(IN_H, 2*OUT_H + 1 - P) in stride-2 F(2x2), IN_W and IN_H in every other mode (see Stride-2 phases)
   * - words per row
     - ceil(pixels/2) in INT8, pixels in FP16

Descriptor checks
~~~~~~~~~~~~~~~~~

The block checks each descriptor before it issues any of its tasks, once
the descriptor's fence and event waits are met. An invalid descriptor
therefore waits like any other and consumes its event flags before it is
reported. The first failing check in the order below is reported as error
code 7, with its number in ERR_CODE[15:8]. An invalid descriptor is an error
like any other (see Errors).

.. list-table:: Checks
   :header-rows: 1

   * - Number
     - Name
     - The descriptor is invalid when
   * - 1
     - MODE
     - MODE is 6 or more
   * - 2
     - FMT_MODE
     - F(4x4) with INT8, or SPARSE with FP16 or with a MODE other than F(2x2)
   * - 3
     - STRIDE_MODE
     - STRIDE2 with F(4x4), with matrix multiply or with SPARSE
   * - 4
     - PAD_MODE
     - PAD with 1x1 or matrix multiply
   * - 5
     - POOL
     - POOL is 3, or pooling with OUT_W or OUT_H below 2, or pooling in stride-2 F(2x2)
   * - 6
     - SIZE
     - IN_W or IN_H is 0 or above 4,096, OUT_W or OUT_H is below 1, or matrix multiply with IN_H other than 1
   * - 7
     - CHANNELS
     - IN_C or OUT_C is 0 or above 8,192, or depthwise with IN_C other than OUT_C
   * - 8
     - BAND
     - BAND_ROWS is 0, or odd with pooling in a direct mode
   * - 9
     - BLOCKS
     - BLOCKS is 0, or above 32 in the resident order, or odd and below IB with SPARSE in the streaming order
   * - 10
     - REGION_FIT
     - a region used by the layer, or a scratchpad source or destination tensor, runs past scratchpad word 65,535 (regions are sized for BAND_ROWS as given, even where it exceeds TR, and the IN regions for the planes of Region shapes)
   * - 11
     - OVERLAP
     - two regions used by the layer overlap, or a scratchpad source or destination tensor overlaps one of them
   * - 12
     - GROUP_FIT
     - a weight group or chunk does not fit half the weight buffer (131,072 bytes) or half the parameter buffer (256 records). In the resident order a group holds min(BLOCKS, OB) output blocks, each with IB pair blocks (one in depthwise) and 8 records. In the streaming order min(BLOCKS, IB) pair blocks are counted for a chunk, which no chunk exceeds, and the parameter half holds the 8 records of one output block. With SPARSE a resident group holds NP sets of 1,664 bytes per output block, and a streaming chunk ceil(min(BLOCKS, IB)/2) sets
   * - 13
     - PITCH
     - a region's row pitch is below its words per row (also for a region of one row), or its plane pitch below rows times row pitch while it holds more than one plane
   * - 14
     - STRIP
     - STRIP_TILES is odd

Check 11 does not compare a layer's source tensor with its own destination
tensor (see Where requests meet). Check 5 refuses pooling in stride-2 F(2x2)
because its 2x2 windows would straddle the 3x3 tiles. Run a pooled stride-2
layer in direct mode instead.

Memory formats
--------------

Activations
~~~~~~~~~~~

Activation tensors use the 8-channel blocked layout
``[channel block][row][column][8 lanes]``. A pixel block holds the 8 lanes of
one pixel: 8 bytes in INT8, 16 bytes in FP16 (little-endian halves). Pixel
(x, y) of channel block cb is at
``ADDR + cb*PLANE_PITCH + y*ROW_PITCH + x*pixel_bytes``, where ADDR and the
pitches are the descriptor's IN, OUT or RES fields. The base and the pitches
may have any byte alignment. In memory any pitch is legal, 0 included, and
in the scratchpad any multiple of 16, so rows and channel blocks may
interleave or overlap. Pixel blocks of an output tensor must not share bytes.

Reads are coarser than writes. A load task reads whole 32-byte beats, and it
may read any beat from the one that holds the lowest byte the task needs to
the one that holds the highest. Such a span takes in the bytes beside a row
within its first and last beats and the gaps between rows that share a
burst (see Load bursts). The memory in that span must have no read side
effects and must answer OKAY. An SLVERR or DECERR on any beat that a task
reads, whether or not its bytes are used, is reported against the task's
descriptor with the burst's AxADDR, like any other read error (see Errors).

When a channel count is not a multiple of eight, the last block has unused
lanes. Input lanes at or beyond IN_C are ignored: their bytes in memory may
hold anything. Output lanes at or beyond OUT_C are written as zero.

Weights
~~~~~~~

Weights are stored per (output block, input block) pair, output block major:
pair (ob, ib) starts at ``WGT_ADDR + (ob*IB + ib)*pair_bytes``. A pair block
holds 64 kernels. Kernel ``k = o*8 + i`` links output lane o to input lane i,
and its taps are row-major (``tap = ky*3 + kx``).

.. list-table:: Weight blocks
   :header-rows: 1

   * - Mode
     - INT8 byte of weight (o, i, tap)
     - Block bytes (INT8, FP16)
   * - 3x3 (direct, Winograd)
     - (o*8 + i)*9 + tap
     - 576, 1,152
   * - 1x1, matrix multiply
     - o*8 + i
     - 64, 128
   * - depthwise
     - o*9 + tap, then zeros
     - 96, 160

A depthwise layer has one block per channel block, at
``WGT_ADDR + cb*pair_bytes``. In FP16 every byte offset doubles and each
weight is a little-endian FP16 value. INT8 weights are signed and
symmetric (no zero point). Weights of input lanes at or beyond IN_C are
ignored.

Sparse sets
^^^^^^^^^^^

With SPARSE the weights are already in the Winograd domain and pruned. For
each output block ob and pair j of input blocks (2j and 2j + 1) one set of
1,664 bytes (52 words of 32 bytes) is stored at
``WGT_ADDR + (ob*NP + j)*1664``. Entry (p, o, k), for Winograd position
``p = 4*row + column`` (0 to 15), output lane o and input lane k, holds a
12-bit signed value u (-2,048 to 2,047) and a select bit s. It weights input
channel ``8*(2j + s) + k`` of position p for output channel ``8*ob + o``,
and the other block's lane k gets weight 0 at that position.

.. list-table:: Sparse set layout
   :header-rows: 1

   * - Bytes
     - Contents
   * - 0 to 127
     - select bits: s of entry (p, o, k) is bit ``p*64 + o*8 + k`` of this little-endian 1,024-bit field (bit b is bit b mod 8 of byte b/8)
   * - 128 + 96*p to 223 + 96*p
     - values of position p: u of entry (p, o, k) is bits ``12*(o*8 + k)`` to ``12*(o*8 + k) + 11`` of this little-endian 768-bit field, two's complement

An entry whose select names a lane at or beyond IN_C contributes nothing,
because that lane's input is zero and the weight sum leaves it out (see
INT8 pipeline). With an odd IB the last pair has no block 2j + 1, so its
entries should have s clear. A weight group or chunk stores its sets one
after another in the order of the weights in memory, so a half of the
weight buffer holds 78 sets.

Parameter records
~~~~~~~~~~~~~~~~~

Output channel o has a 16-byte record at ``PAR_ADDR + 16*o``.

.. list-table:: Parameter record
   :header-rows: 1

   * - Bytes
     - INT8 layer
     - FP16 layer
   * - 0 to 3
     - bias, int32
     - bias, FP32
   * - 4 to 7
     - multiplier, int32
     - scale, FP32
   * - 8
     - shift, 0 to 63 in bits 5:0
     - zero
   * - 9 to 15
     - zero
     - zero

Scratchpad
----------

The activation scratchpad holds 65,536 words of 128 bits (1 MiB). Word ``a``
sits in bank ``a mod 16``. A word holds two horizontally adjacent INT8 pixel
blocks (even pixel in bytes 0 to 7) or one FP16 pixel block.

A layer moves its data through up to six regions of the scratchpad: IN0,
IN1, RES0, RES1, OUT0 and OUT1. The two regions of a kind alternate, so
that one can be loaded or stored while the other is in use. Each region has
its base from the descriptor and the row and plane pitch of its kind, in
words. Pixel (x, y) of plane p of a region is in word
``base + p*plane_pitch + y*row_pitch + (x >> 1)`` in INT8 and
``base + p*plane_pitch + y*row_pitch + x`` in FP16. A region's extent runs
from its base to its last used word. The RES regions are used only with RES
set.

.. list-table:: Region shapes
   :header-rows: 1

   * - Region
     - Planes
     - Rows
     - Pixels per row
   * - IN
     - IB (resident); IB with KEEP, else min(BLOCKS, IB) (streaming)
     - band input rows
     - band input columns
   * - RES
     - BLOCKS (resident); OB (streaming)
     - BAND_ROWS*TH
     - ST*TW
   * - OUT
     - BLOCKS (resident); OB (streaming)
     - BAND_ROWS*TH, halved with pooling
     - ST*TW, halved with pooling

Depthwise layers hold BLOCKS planes in IN as well (resident order).

KEEP takes effect only in a layer that streams (STREAM set, mode not
depthwise) and is ignored in every other layer. With KEEP in effect each IN
region holds IB planes, and that extent is the one used by the REGION_FIT,
OVERLAP and PITCH checks, by the cross-layer region wait and by the rule that
a resident tensor must not overlap a running layer's regions. A streaming
layer whose IN regions cannot hold IB planes is thus an invalid descriptor
with KEEP set. Clear KEEP to run it with min(BLOCKS, IB) planes.

A row pitch of 4 modulo 16 words makes the Winograd and direct windows
conflict-free across the banks. Stride-2 F(2x2) reads every second row of
IN. An INT8 step reads at most 16 words there, 4 rows by 4 words at the first
tile of a tile row and 4 rows by 3 new words at each later tile, and an IN
row pitch of 2 modulo 16 puts them in distinct banks. An FP16 step reads the
same pixels, one a word, over its four cycles. A SPARSE step reads the same
window from two planes of IN, 8 words at each later tile and 16 at the first
tile of a tile row, and an IN row pitch of 4 modulo 16 with an IN plane pitch
of 2 modulo 4 puts them in distinct banks. Other pitches are legal, and
their bank conflicts cost cycles, never data.

Resident tensors
~~~~~~~~~~~~~~~~

A layer with DST_SPAD set stores its output into a tensor in the scratchpad
instead of memory, in the memory layout, at the byte address OUT_ADDR[19:0]
with the OUT pitches. It writes whole words, so with an odd INT8 output width
the last word of each row also holds a zero pixel block. A later layer with
SRC_SPAD set reads such a tensor as its input, with the same padding as from
memory.

The later layer needs no FENCE. The region wait (see Layers in flight) counts
resident tensors as regions, so the reader's first task waits until no task
of the writer that stores into the tensor is queued or running, and the
reader sees the tensor as written. A resident tensor must not overlap any
region of a layer that runs while the tensor is in use, from the start of the
layer that writes it to the completion of the last layer that reads it.

Layer execution
---------------

The block cuts a layer's output into tiles and the tile rows into bands. It
loads a band's inputs into the scratchpad, computes the band's tiles in
batches that share one weight set, and stores the band's output while the
next band computes.

Tiles and bands
~~~~~~~~~~~~~~~

The output is cut into TC x TR tiles of TW x TH pixels, and the tile rows
into bands of BAND_ROWS tile rows (the last band may be shorter). Band b
covers output rows from ``b*BAND_ROWS*TH``. Its input rows start at image row
``b*BAND_ROWS*TH*S - P`` and its input columns at image column ``-P`` (see
Column strips for a strip other than the first). The input band covers
whole tiles, so partial right and bottom tiles are computed in full from
padding. Pixels outside the image read as the padding value, which is ZP_IN
in every byte in INT8 and +0.0 in FP16.

.. list-table:: Tiles per mode
   :header-rows: 1

   * - Mode
     - Formats
     - Tile
     - Passes per (output block, input block)
     - Batch
   * - F(2x2,3x3)
     - INT8, FP16
     - 2x2 output from 4x4 input, 16 positions
     - 1
     - 64
   * - F(4x4,3x3)
     - FP16
     - 4x4 output from 6x6 input, 36 positions in rounds of 16, 16 and 4
     - 3
     - 16
   * - stride-2 F(2x2,3x3)
     - INT8, FP16
     - 3x3 output from four 4x4 phase tiles, 16 positions
     - 4, one per phase
     - 64
   * - direct 3x3, stride 1 or 2
     - INT8, FP16
     - 16 output pixels of one row
     - 9
     - 64
   * - depthwise 3x3, stride 1 or 2
     - INT8, FP16
     - 16 output pixels of one row
     - 9 (only ib = ob)
     - 64
   * - 1x1, stride 1 or 2; matrix multiply
     - INT8, FP16
     - 16 output pixels of one row
     - 1
     - 64

A matrix multiply of an M x IN_C matrix by an IN_C x OUT_C matrix is a 1x1
layer on a one-row tensor of width M.

Stride-2 phases
^^^^^^^^^^^^^^^

Stride-2 F(2x2) computes each 3x3 output tile from four phases of its input
(see Winograd matrices). Phase ``ph = 2*p + q``, with p and q each 0 or 1,
takes the pixels of row parity p and column parity q of the IN region. Row 0
of the region is the band's first input row, or the batch's first input row
for a chunk that loads its own input (streaming order with KEEP clear), and
column 0 is the strip's first input column. The tile at tile row ti and tile
column tj, both counted from that origin, has its input origin at row
``iy = 6*ti`` and column ``ix = 6*tj`` of the IN region, and its phase tile
for phase ph is the 4x4 array

.. code-block:: text

   d[a][b] = IN region pixel (row iy + p + 2*a, column ix + q + 2*b),   a, b = 0 to 3

except for the forced zeros. With p = 1 the row a = 3, and with q = 1 the
column b = 3, are not read and hold 0 in INT8 and +0 in FP16. Those pixels
lie outside the receptive field of every output of the tile and meet only
padding taps, so a band needs no input row or column beyond its band input
rows and columns. Because ix is even, a phase reads only the pixels of its
own column parity in INT8, the low pixel block of each word for q = 0 and the
high one for q = 1.

Phase ph weights the phase tile with the 2x2 sub-kernel

.. code-block:: text

   g_ph[a][b] = g[2*a + p][2*b + q],   a, b = 0 or 1

of each 3x3 kernel g, where a tap with 2*a + p or 2*b + q above 2 is a padding
tap of value 0 in INT8 and +0 in FP16. Phase 0 thus reads taps 0, 2, 6 and 8,
phase 1 taps 1 and 7, phase 2 taps 3 and 5, and phase 3 tap 4.

Every load of a stride-2 F(2x2) input treats the image as EW pixels wide and
EH rows high (see Derived sizes). Pixels at or beyond column EW or row EH
read as the padding value, as pixels outside the image do, and are not read
from the input tensor. No stored output reads them, but with PAD clear and an
even IN_W or IN_H they can fall inside the last tile's phase tiles, where the
input transform would carry a NaN or an infinity from them into stored
outputs that direct stride 2 computes as finite values. INT8 results are the
same either way, and FP16 results differ only where such pixels hold NaN or
an infinity.

Batches
~~~~~~~

The tiles of a band are computed in batches of at most the tiles that the
Batch column of Tiles per mode gives. If a tile row holds no more tiles than
that, a batch is as many whole tile rows as fit. Otherwise a batch is a
segment of one row of at most that many tiles. Batches never cross a band
and always start at an even tile column.
With pooling in a direct mode, batches hold complete pairs of tile rows, or
segments of up to 32 tile columns across both rows of a pair, and the tiles
come in the order (y, c), (y+1, c), (y, c+1), (y+1, c+1) and so on, so each
pooling window is complete in two consecutive tiles.

The next weight set is filled after the swap that starts a pass, and in
INT8 it reaches the array about 25 cycles after that swap (a 16-step pass is
followed by 9 idle cycles). A stride-2 F(2x2) pass of fewer steps leaves the
array waiting, so the array then runs at the pace of the weight sets. Every
layer with an output of 12x12 or smaller has batches of at most 16 tiles and
only such passes. Those with an output of 9x9 or smaller gain little over
direct stride 2, and for them you can choose either mode.

Loop orders
~~~~~~~~~~~

A layer runs in one of two loop orders. The resident order loads a weight
group once and every input band once per weight group. The streaming order
loads the weights of each output block in chunks of input blocks, and places
layers whose weights or input band do not fit the resident order.

In the resident order (STREAM clear) the output blocks are split into weight
groups of BLOCKS blocks. For each group the weights of all its pairs and its
parameter records are loaded once. For each band the input band (every input
block) and, with RES, the residual band of the group's channels are loaded.
Each batch is then computed for each output block of the group, and the
band's output is stored.

In the streaming order (STREAM set) the input blocks are split into
n = ceil(IB/BLOCKS) chunks of consecutive blocks whose sizes differ by at
most one. The first IB mod n chunks hold floor(IB/n) + 1 blocks and the
others floor(IB/n), so IB = 20 with BLOCKS 8 gives chunks of 7, 7 and 6
blocks. Depthwise layers ignore STREAM and always run in the resident
order.

With KEEP set (see Region shapes) each band first loads its input band,
every input block, into IN and, with RES, the residual band of every output
block. For each batch and output block the block's parameter records are
loaded, then each chunk loads its weights and is computed from the kept
input, and the accumulated sums carry from chunk to chunk. The input is read
once per band, and only weights and parameters are loaded per output block.

With KEEP clear the order of tasks is the same, but the band loads no input.
Each chunk loads the batch's input rows of its own input blocks together
with its weights, so the input is read once per output block. This holds
also when IB is at most BLOCKS and the whole input would fit.

In both cases the band's output, every output block, is stored after its last
batch.

With SPARSE a pass serves a pair of input blocks instead of one block. Each
output block takes NP passes, pair 0 to NP - 1, each with the pair's set
and the whole batch, in both loop orders. In the streaming order the chunks
hold whole pairs: the NP pairs are split into n = ceil(NP/(BLOCKS/2))
chunks, or one chunk when BLOCKS is at least IB, whose sizes in pairs differ
by at most one, the first NP mod n chunks holding floor(NP/n) + 1 pairs. A
chunk's input blocks are those of its pairs, so with an odd IB the last chunk
holds one block fewer than twice its pairs. IB = 20 with BLOCKS 8 thus gives
chunks of 4, 3 and 3 pairs (8, 6 and 6 blocks).

In stride-2 F(2x2) every (output block, input block) pair is computed as four
passes, phases 0, 1, 2 and 3 in that order, each with its own weight set and
the whole batch. This holds in both loop orders, for every chunk, with KEEP
set or clear, and in every strip.

Column strips
~~~~~~~~~~~~~

A layer too wide for its regions is cut into column strips of ST tile
columns, left to right. The last strip may be narrower. The block runs the
layer's loop order once per strip, as if the strip were the whole image, so
in the resident order each weight group is loaded again for every strip.
Strip s covers tile columns ``s*ST`` to ``min((s+1)*ST, TC) - 1``. Its input
columns start at image column ``s*ST*TW*S - P``, and it reads the halo
columns that a band reads as halo rows, padded where they fall outside the
image. Batches never cross a strip, and each band of a strip stores only the
strip's output columns. Strips change no output bit. Because ST is even, a
strip starts at an even tile column and at an even output pixel (output
column ``3*s*ST`` and input column ``6*s*ST - P`` in stride-2 F(2x2)). With
pooling and an odd OUT_W, a last strip can hold no pooled column (direct 3x3
with OUT_W 33 and STRIP_TILES 2, for example). Such a strip is skipped,
because it has nothing to store.

Output writes
~~~~~~~~~~~~~

Each band's store writes the output rows of the band that lie inside the
image, columns 0 to OUT_W - 1 (PW and PH with pooling), for the channel
blocks of the group. Every output pixel block of the layer is written to
memory exactly once. Partial tiles, outputs of width or height one and
channel counts that are not multiples of eight are covered by the same rule.

Computation writes every pixel of its tiles into the OUT region, including
the rows and columns of partial tiles beyond OUT_W and OUT_H, which the store
clips. In stride-2 F(2x2) the tile at tile column tj of its strip writes the
strip's output columns ``3*tj`` to ``3*tj + 2``. An INT8 word holds output
pixels 2k and 2k + 1, so the third pixel of each row of a tile at an even
tile column shares its word with the first pixel of the same row of the next
tile. When a tile at an even tile column is the last of its row in the strip,
its third pixel is written with an upper pixel block of any value, which the
store clips.

Sparse Winograd-domain weights
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An INT8 F(2x2) layer with stride 1 can take its weights as pruned
Winograd-domain sets (see Sparse sets) when you set SPARSE. In each
position, output lane and input lane at most one block of a pair of input
blocks has a nonzero weight, so every multiplier does the useful product of
one of the two blocks and a pass covers the pair. The layer then makes half
the passes of the dense layer, with the same tiles, batches, bands, strips,
loop orders, residual and pooling. Its results follow the INT8 pipeline's
SPARSE steps.

A sparse set is 1,664 bytes against 1,152 for the two dense pair blocks it
replaces, so the layer reads 1.44 times the weight bytes of the dense layer,
and a set fills in 26 cycles against 16 for a dense set. The mode pays when each pass
is long enough to hide its set:

- A set reaches the array about 34 cycles after the swap that starts the
  pass before, so passes of fewer than about 34 tiles leave the array
  waiting.
  Batches of whole tile rows reach 64 tiles on most layers. Where a tile row
  is short (a 56-pixel row has 28 tiles), choose an even BAND_ROWS so that a
  batch holds two rows or more.
- In the streaming order each chunk loads its sets behind the compute of the
  chunk before. A set is 52 beats, about 65 cycles at 80% read ready, so
  batches of fewer tiles than that run at the pace of the weight reads, and
  below about 33 tiles the dense layer is faster. Deep layers with small
  images (7x7 and 14x14) are such layers.

Layers in flight
~~~~~~~~~~~~~~~~

Loads, computation and stores of neighbouring bands and layers overlap. The
block keeps every region's data intact while a unit still needs it, so a
load never overwrites a region that compute, post-processing or a store
still reads. The same holds for the two halves of the weight buffer and of
the parameter buffer.

A new layer's tasks follow those of the older layers. When one of its
regions or resident tensors overlaps a region or resident tensor of an older
layer, its first task waits until no queued or running task of an older
layer uses an overlapping region. This is the region wait. It uses each
region's extent as the descriptor checks size it (see Scratchpad).

Numerics
--------

INT8 pipeline
~~~~~~~~~~~~~

INT8 results are exact and defined bit for bit. For each output pixel and
output channel o the block computes, in this order:

#. ``acc``: the sum over every tap and every input lane below IN_C of
   ``w * x``, where x is the raw signed input byte (padding pixels hold
   ZP_IN) and w the signed weight.
#. ``t = sat32(acc - ZP_IN * wsum[o] + bias[o])``, where ``wsum[o]`` is the
   sum of channel o's raw weights over every tap and every input lane below
   IN_C (depthwise: its own kernel). Because padding holds the zero point,
   this equals the sum of ``w * (x - ZP_IN)`` over the window.
#. ``y = sat32((t * mult[o] + round(shift)) >>> shift)``: a 64-bit product,
   ``round(s) = 2^(s-1)`` for s above 0 and 0 for s = 0, and an arithmetic
   shift right by shift[o]. The sum is exact: with t = mult = -2^31 and a
   shift of 63 it is 2^63, which needs 65 bits, and y is 1.
#. With RES set: ``r = (res - ZP_RES) * RES_MULT``, ``y = sat32(y + ((r +
   round(RES_SHIFT)) >>> RES_SHIFT))``, where res is the residual byte of the
   same pixel and channel (before pooling).
#. Activation. ReLU: ``y = max(y, 0)``. ReLU6: ``y = min(max(y, 0),
   RELU6_MAX)``. Leaky ReLU: for y below 0,
   ``y = sat32((y * LEAKY_MULT + round(LEAKY_SHIFT)) >>> LEAKY_SHIFT)``.
#. ``q = sat8(y + ZP_OUT)``.
#. Pooling over each 2x2 window of q: max, or average
   ``(q0 + q1 + q2 + q3 + 2) >>> 2``.

``sat32`` and ``sat8`` clamp to the signed 32-bit and 8-bit ranges, and
``>>>`` is an arithmetic shift (rounding half up).

Winograd F(2x2,3x3) in INT8 uses 2G in place of G, so every transformed
weight is an integer:

.. code-block:: text

   B^T = [ 1  0 -1  0 ]    2G = [ 2  0  0 ]    A^T = [ 1  1  1  0 ]
         [ 0  1  1  0 ]         [ 1  1  1 ]          [ 0  1 -1 -1 ]
         [ 0 -1  1  0 ]         [ 1 -1  1 ]
         [ 0  1  0 -1 ]         [ 0  0  2 ]

``U = (2G) g (2G)^T`` and ``V = B^T d B`` (d the raw input tile) are
multiplied element by element, summed over the input channels, and the
output transform ``A^T M A`` divided by 4 gives exactly step 1 above. INT8
Winograd output is therefore bit-identical to INT8 direct output.

Stride-2 F(2x2) in INT8 uses the F(3x3,2x2) matrices (see Winograd matrices)
with 2G' in place of G':

.. code-block:: text

   B'^T = [ 1  0 -1  0 ]    2G' = [ 2  0 ]    A'^T = [ 1  1  1  0 ]
          [ 0  1  1  0 ]          [ 1  1 ]           [ 0  1 -1  0 ]
          [ 0 -1  1  0 ]          [ 1 -1 ]           [ 0  1  1  1 ]
          [ 0 -1  0  1 ]          [ 0  2 ]

For each phase, ``U = (2G') g_ph (2G')^T`` and ``V = B'^T d B'`` (d the
phase tile, g_ph the sub-kernel, see Stride-2 phases) are multiplied element
by element. For each output channel and position, M is the sum of these
products over the input blocks, the four phases and the input lanes below
IN_C. The 3x3 output tile ``(A'^T M A') >>> 2`` is exact and gives step 1
above, so INT8 stride-2 F(2x2) output is bit-identical to INT8 direct
stride-2 output, and steps 2 to 6 are unchanged. In step 2, ``wsum[o]`` still
sums all nine raw taps. Each phase pass contributes the raw taps of its own
phase, so the four passes of a block pair take every tap once.

With SPARSE, steps 1 to 3 of the INT8 pipeline are replaced by the four
below, and steps 4 to 7 are unchanged.

#. ``V = B^T d B`` of each input lane's 4x4 tile, as in F(2x2), with V = 0
   for lanes at or beyond IN_C. For position p and output channel o,
   ``M[p] = sum over pairs j and lanes k of u * V[p][8*(2j + s) + k]``, with
   u and s of entry (p, o, k) of set (ob, j).
#. ``acc = A^T M A``, without the division by 4. It fits the signed 36-bit
   range of every layer (see Accumulator bound).
#. ``t = sat32(acc - 4 * ZP_IN * wsum[o] + 4 * bias[o])``, where ``wsum[o]``
   is the sum of u over the entries (5, o, k) of every set of output block
   ob whose channel ``8*(2j + s) + k`` is below IN_C. Position 5 is (1, 1),
   where a constant input ZP_IN gives ``V = 4 * ZP_IN`` and every other
   position gives 0.
#. ``y = sat32((t * mult[o] + round(shift + 2)) >>> (shift + 2))``, with the
   shift field of the parameter record, so shifts of 0 to 63 stay legal and a
   record means the same as in a dense layer.

Because t is four times the value of a dense layer with the same weights,
the clamp of step 3 is reached at a quarter of the dense range. A dense
kernel g whose block 2j + 1 is zero, stored as ``u = (2G) g (2G)^T`` of
block 2j with every s clear, therefore gives bytes identical to INT8 direct
and F(2x2) with the same parameters wherever ``acc - ZP_IN * wsum[o] +
bias[o]`` of the dense layer lies within -2^29 to 2^29 - 1.

Accumulator bound
~~~~~~~~~~~~~~~~~

With ``|w|, |x| <= 128``:

- Direct: a product is at most 2^14, and a layer of 8,192 input channels sums
  73,728 of them: at most 2^30.2.
- F(2x2): ``|U| <= 128 * 3 * 3 = 1,152`` (12 bits signed) because each row of
  2G sums to at most 3 in magnitude; ``|V| <= 4 * 128 = 512`` (10 bits
  signed). A product is at most 589,824 (2^19.2), and 8,192 channels sum to
  at most 2^32.2.
- Stride-2 F(2x2): ``|U| <= 128 * 2 * 2 = 512`` (11 bits signed, reached
  with weights of -128) because each row of 2G' sums to 2 in magnitude. V
  lies from -512 to 510 (10 bits signed). A product is at most 2^18 (20 bits
  signed), and 8,192 channels over the four phases sum to at most 2^33.
- The 36-bit accumulator holds 2^35, so none of these overflows. Each output
  of ``A^T M A`` or ``A'^T M A'`` sums at most 9 accumulator entries: at most
  2^35.4 in F(2x2) and 2^36.2 in stride-2 F(2x2), inside the 38 bits of the
  output transform. The division by 4 is exact.
- SPARSE: ``|u| <= 2,048`` and ``|V| <= 512``, so a product is at most
  2^20 (22 bits signed), and the 4,096 entries of 8,192 input channels sum
  to at most 2^32. An output of ``A^T M A`` sums 9 entries of M, but the 9
  transformed inputs of one tile cannot all reach 512 in magnitude together:
  a search over the extreme input tiles and weights gives at most 7,836,166
  for one entry, so an output stays within 4,096 * 7,836,166 (2^34.9) and fits 36
  bits signed. The weight sum of position (1, 1) is at most 2^23 in
  magnitude.
- Step 2 can exceed 32 bits (``ZP_IN * wsum`` reaches 2^30.2 and the bias
  2^31) and saturates.

FP16
~~~~

FP16 layers take IEEE binary16 inputs, weights and residuals, compute in IEEE
binary32 at the points named below, and write binary16 outputs. Subnormals are
kept everywhere, in operands and in results. ``RNE32(x)`` rounds an exact
value x to binary32 with round-to-nearest-even, gradual underflow and overflow
to infinity, and ``RNE16`` does the same to binary16. Conversion from FP16 to
FP32 is exact. A finite value is written as ``(-1)^s * m * 2^q`` with integer
m. In FP32, ``m = (e != 0)*2^23 + f`` and ``q = max(e, 1) - 150``. In FP16,
``m = (e != 0)*2^10 + f`` and ``q = max(e, 1) - 25``.

For each output pixel and output channel o the block computes:

#. Transformed operands. In the direct modes (direct 3x3, depthwise, 1x1 and
   matrix multiply) the operands are the FP16 inputs and weights converted to
   FP32. In the Winograd modes, ``V = B^T d B`` and ``U = G g G^T`` are
   computed exactly and rounded once, ``V = RNE32(exact)`` and
   ``U = RNE32(exact)``, element by element. Only the terms whose
   coefficient is nonzero are read. F(2x2) uses the exact G. F(4x4) uses G
   with its fractions replaced by their nearest FP32 values: 1/6 by
   0x3E2AAAAB, 1/12 by 0x3DAAAAAB and 1/24 by 0x3D2AAAAB (1/4 is exact). The
   exact value then still has a finite binary expansion. Stride-2 F(2x2)
   forms ``V = B'^T d B'`` of each phase tile and ``U = G' g_ph G'^T`` of
   each sub-kernel in the same way. A forced zero of the phase tile and a
   padding tap of the sub-kernel are each a term of value +0 wherever their
   coefficient is nonzero.
#. Dot products. For each position (Winograd) or tap (direct), output channel
   o takes the eight exact products ``V[i] * U[o][i]`` of its input lanes and
   sums them with one rounding, ``FSUM`` below with P = 48. Input lanes at or
   beyond IN_C contribute +0 (both operands are +0). In depthwise layers
   every product between different lanes is +0 whatever its operands, so a
   special value in one channel never reaches another.
#. Accumulation. The first pass into an accumulator entry stores the dot
   product as it is, and every later pass adds it with one binary32 addition,
   ``acc = RNE32(acc + dot)``. Passes follow the loop order: input blocks in
   ascending order (chunk by chunk in the streaming order) and, within an
   input block, taps 0 to 8, or phases 0 to 3 in stride-2 F(2x2). The first
   pass into a stride-2 F(2x2) entry is thus phase 0 of the first input
   block. In F(4x4) each position round has its own entries.
#. Output transform. In the Winograd modes each output is ``FSUM`` with
   P = 24 of the terms ``A^T[a][i] * M[i][j] * A^T[b][j]`` whose coefficient
   is nonzero, with A'^T in place of A^T in stride-2 F(2x2), which gives 9
   outputs from one accumulator row. Every coefficient is a signed power of
   two, so a term is the FP32 accumulator value ``M[i][j]`` with its
   exponent raised by k and its sign changed with the coefficient, for a
   coefficient of plus or minus 2^k. In the direct modes the output is the
   accumulator value.
#. Post-processing, with y the result of step 4 and bias, scale the FP32
   values of the parameter record:

   - ``t = RNE32(y + bias[o])``, then ``t = RNE32(t * scale[o])``;
   - with RES, ``t = RNE32(t + RNE32(r * FP_RES_SCALE))``, where r is the
     residual's FP16 value of the same pixel and channel;
   - ReLU gives t when t is above zero or NaN, and +0 otherwise. ReLU6 gives
     the ReLU result, or 6.0 where that is above 6.0. Leaky ReLU gives
     ``RNE32(t * FP_LEAKY)`` when t is below zero and t otherwise, so NaN and
     -0 pass;
   - the output is ``RNE16(t)``.
#. Pooling on the FP16 outputs a, b, c and d of the window pixels (x, y),
   (x+1, y), (x, y+1) and (x+1, y+1): max gives NaN if any of them is NaN and
   otherwise the largest, with -0 below +0. Average gives
   ``RNE16(RNE32(RNE32(RNE32(a + b) + RNE32(c + d)) * 0.25))``.

Fused sum
^^^^^^^^^

``FSUM`` adds n terms with one rounding. Each term is NaN, an infinity, or a
finite value ``(-1)^s * m * 2^q`` with ``0 <= m < 2^P`` (m = 0 is a zero of
sign s). A product of two FP32 operands has ``m = m_a * m_b``,
``q = q_a + q_b`` and the sign ``s_a xor s_b``. It is NaN when either
operand is NaN or an infinity meets a zero, and otherwise infinite when
either operand is infinite. The result is found in this order:

#. If a term is NaN, or there are infinite terms of both signs, the result
   is NaN. Otherwise, if a term is infinite, the result is that infinity.
#. If every term has m = 0, the result is -0 when every term is -0, and +0
   otherwise.
#. The anchor is ``Q = max(q + P)`` over the terms with m above zero, and the
   window's least significant bit has weight ``2^L`` with ``L = Q - P - 3``
   (three guard bits). Each term's magnitude is truncated to a multiple of
   ``2^L``, and a sticky bit that is 1 when the truncation lost anything is
   appended below it: ``A = 2*floor(m * 2^(q - L)) + sticky``. The sign is
   applied after the sticky bit, so a negative term's sticky bit counts
   negative. ``S`` is the exact integer sum of the signed A of every term.
#. The result is ``RNE32(S * 2^(L - 1))``, or +0 when S is 0.

The exact transforms of step 1 follow rules 1 and 2 for special values and
zeros, with each term's sign the sign of its coefficient times the sign of
its input. An exact sum of zero from nonzero terms is +0.

Special values
^^^^^^^^^^^^^^

A NaN input or weight gives NaN at every output whose computation reads it,
and every NaN output is written as 0x7E00. Because zero-coefficient terms are
not read, a NaN or an infinity at a Winograd tile corner reaches only the
positions and outputs whose terms read that corner. In the direct modes an
infinite input gives an infinity, or NaN where it meets a zero weight or an
opposite infinity. In the Winograd modes the transforms add and subtract
neighbouring pixels, so an infinite input can give NaN at outputs of a tile
whose input window holds it, where direct mode gives an infinity. Finite FP16
inputs never overflow the FP32 transformed operands: in F(4x4), ``|V|`` stays
below ``100 * 65,504``.

Winograd matrices
^^^^^^^^^^^^^^^^^

F(2x2,3x3) uses B^T and A^T of the INT8 section and
``G = [1 0 0; 1/2 1/2 1/2; 1/2 -1/2 1/2; 0 0 1]``. F(4x4,3x3) uses the
matrices from the interpolation points 0, 1, -1, 2, -2 and infinity:

.. code-block:: text

   B^T = [ 4  0 -5  0  1  0 ]   G = [  1/4     0     0   ]   A^T = [ 1  1  1  1  1  0 ]
         [ 0 -4 -4  1  1  0 ]       [ -1/6  -1/6  -1/6  ]         [ 0  1 -1  2 -2  0 ]
         [ 0  4 -4 -1  1  0 ]       [ -1/6   1/6  -1/6  ]         [ 0  1  1  4  4  0 ]
         [ 0 -2 -1  2  1  0 ]       [  1/24  1/12  1/6  ]         [ 0  1 -1  8 -8  1 ]
         [ 0  2 -1 -2  1  0 ]       [  1/24 -1/12  1/6  ]
         [ 0  4  0 -5  0  1 ]       [   0     0     1   ]

Position ``p = 6*i + j`` is row i, column j of the 6x6 Winograd domain
(``p = 4*i + j`` in F(2x2)). F(4x4) delivers the 36 positions in three
rounds: positions 0 to 15, 16 to 31 and 32 to 35. Each round is a pass with
its own weight set, so a tile takes three passes per (output block, input
block) pair.

Stride-2 F(2x2) splits the input, counted from its padded origin (image row
and column -P), into the four phases ``x_pq[i][j] = x[2*i + p][2*j + q]``, and
each kernel into the sub-kernels g_pq of Stride-2 phases. A stride-2
correlation with the 3x3 kernel is the sum of the four stride-1 correlations
of x_pq with g_pq, each with a kernel of at most 2x2. Each of these is
computed with F(3x3,2x2), three outputs from a two-tap kernel, whose
matrices come from the points 0, +1, -1 and infinity. It uses B'^T and A'^T
of the INT8 section and ``G' = [1 0; 1/2 1/2; 1/2 -1/2; 0 1]``. A 3x3 output
tile takes one 4x4 phase tile of each phase. The accumulator sums the four
phases together with the input channels, so the output transform of one
accumulator row gives the whole tile. Position ``pos = 4*i + j`` is row i,
column j of the 4x4 Winograd domain, as in F(2x2), and the mode uses the
same 16 positions, accumulator rows and array groups.

F(4x4) computes a batch of 16 tiles per weight set where the requirements'
array takes 64. A tile's 36 positions take three accumulator rows, so 64
tiles would need 2,304 accumulator entries per channel block against the
1,024 that the accumulator holds. Sixteen tiles are the largest power of two
that fits, and a 16-tile pass still keeps the array busy for 64 cycles. That
is long enough to load the next weight set when its weights are in the weight
buffer at least 17 cycles before the swap. A set whose weights arrive later
stalls the array until it is full (see Known issues, Late weight requests in
FP16).

Accuracy
^^^^^^^^

The FP16 Winograd modes meet these bounds against a float64 direct
convolution of the same inputs, on uniform random layers: the largest
absolute error divided by the sum of the absolute products over the
receptive field stays below 2^-9 for F(2x2,3x3), at stride 1 and at stride
2, and below 2^-7 for F(4x4,3x3).

FP16 throughput
^^^^^^^^^^^^^^^

An FP16 step takes four array cycles, because the 1,024 cells form 256 FP16
multipliers. The accumulator drains FP16 layers at one output pixel by eight
channels a cycle, a quarter of the INT8 rate. An F(2x2) batch of 64 tiles
takes 256 array cycles per pass, the same as the drain of its 256 pixels, so
F(2x2) and direct 3x3 layers never wait on the drain. A four-pixel FP16 drain
would need four times the FP32 output-transform and post-processing
hardware. FP16 1x1 and matrix multiply layers with fewer than four input
blocks, and F(4x4) layers with one input block, wait on the drain. At a change
of format between consecutive layers the first step of the new format waits
until the array is empty, and after FP16 steps also until the accumulator's
FP16 updates, which take four cycles longer than INT8 ones, have finished.
This costs about 10 cycles from INT8 to FP16 and 14 from FP16 to INT8.

Stride-2 F(2x2) drains a tile in nine one-pixel beats in FP16 and in three
beats of one three-pixel row in INT8, one beat a cycle, so a 64-tile batch
drains in 576 or 192 cycles. Its four passes per block pair keep the array
busy for at least 16 cycles a tile in FP16 and 4 in INT8, so stride-2 F(2x2)
layers never wait on the drain.

AXI4 master
-----------

The DMA moves every load, store and descriptor fetch as INCR bursts of full
32-byte beats, by the rules below. A load may read more bytes than it uses,
within the span of its task (see Activations).

.. list-table:: AXI behaviour
   :header-rows: 1

   * - Item
     - Rule
   * - Bursts
     - INCR only, AxSIZE 5 (32 bytes), AxLEN 0 to 15, start address aligned to 32 bytes, never across a 4 KiB boundary
   * - Other fields
     - AxLOCK 0, AxCACHE 0b0011, AxPROT 0b000
   * - IDs
     - ARID is the read slot, 0 to 15; AWID is the write slot, 0 to 7; an ID is reused only after its burst has completed
   * - Outstanding
     - at most 16 read bursts and 8 write bursts
   * - Read data
     - beats of different IDs may arrive in any order and interleaved; beats of one ID in order. RREADY is high outside reset
   * - Write data
     - W beats follow the order of the AW handshakes; a burst's first W beat is presented only after its AW handshake. WSTRB is all ones except on the partial first and last beats of a run of bytes; bytes outside the moved data are never strobed
   * - Write responses
     - in any order; BREADY is high outside reset
   * - Responses
     - OKAY and EXOKAY succeed; SLVERR and DECERR are errors. Every beat of an erroring read burst is still accepted

Load bursts
~~~~~~~~~~~

A load reads, for each row of its box, the bytes that lie inside the image
(for a weight or parameter load, its whole linear range), where the image of
a stride-2 F(2x2) input load is its effective image (see Stride-2 phases).
Every load burst lies inside one aligned 512-byte block of 16 beats, so it
never crosses a 4 KiB boundary, and a row that touches several blocks is read
in one burst per block. Rows without bytes to read (pad rows above or below
the image, rows of a box wholly left or right of it) cost no read.

Each load that Loop orders names is one load task, and a layer cut into
column strips issues its loads for each strip. An input or residual task's
box is walked planes outermost, then rows from top to bottom, over the
strip's input columns (output columns for the residual band, see Column
strips).

.. list-table:: Load tasks
   :header-rows: 1

   * - Load
     - Planes
     - Rows
   * - input band (resident order, and a streaming layer that keeps its input)
     - every input block; in a depthwise layer the weight group's blocks
     - the band's input rows
   * - input rows of a chunk (streaming order without a kept input)
     - the chunk's input blocks
     - the batch's input rows
   * - residual band
     - the weight group's output blocks (resident order), every output block (streaming order)
     - the band's output rows
   * - weights
     - one linear range: the weight group's pairs (resident order), or the pairs of one output block with the chunk's input blocks (streaming order). With SPARSE the ranges hold the sets of the same blocks
     - none
   * - parameter records
     - one linear range: the weight group's records (resident order), or one output block's (streaming order)
     - none

Rows that lie close in memory share a burst. Let P be a row with bytes to
read and R the next such row of the same load task in walk order. R joins
the burst that holds the last beat of P when all of these hold:

- the task reads memory, as residual, weight and parameter loads always do,
  and input loads do with SRC_SPAD clear;
- R's first beat is P's last beat, or lies in the same 512-byte block one,
  two or three beats after it, so that at most two whole beats (64 bytes)
  that neither row needs lie between them;
- the burst then serves at most 16 consecutive rows of the walk, counted
  from the row of its first beat to R, rows without bytes included.

When R joins, the beats between P and R are read and their bytes dropped,
and a first beat of R that is also P's last beat is read once. If R goes on
past the end of the block, the rest of R starts a new burst at the next
block, and that burst counts its rows from R.

When R does not join, it starts a new burst at its own first beat, and that
burst counts its rows from R. Within one task a first beat of R that is also
P's last beat is kept out only by the 16-row limit, and it is then read
twice, as the last beat of P's burst and the first of R's. Rows of two tasks
never share a burst, so a beat that both tasks need is read by each. For
example, INT8 rows of one pixel at a row pitch of 8 bytes, starting 8 bytes
into a block, put rows 0 to 15 in one burst of beats 0 to 4, and row 16,
which lies in beat 4, starts a burst at beat 4.

The gap limit of two beats covers the padding of 7-pixel and 14-pixel rows
(56 and 112 bytes in INT8, 112 and 224 bytes in FP16) to a row pitch that is
a multiple of 64 or 128 bytes. Reading such a gap costs the bus two beats,
where a burst of its own would hold one of the 16 read slots for the whole
read latency. Rows of a dense tensor have no gap, so a box of the full image
width is read in whole 16-beat blocks wherever a block spans at most 16 rows
of the walk. Every beat of a burst lies in the span of its task, so the rule
for that memory and its errors under Activations covers gap beats as well.

Errors
------

An error is an SLVERR or DECERR response to a burst of a load, a store or a
descriptor fetch, or an invalid descriptor. Each error belongs to the
descriptor whose task or fetch it was.

.. list-table:: Error codes
   :header-rows: 1

   * - Code
     - Meaning
   * - 0
     - no error
   * - 1, 2
     - SLVERR, DECERR on a read of a load task
   * - 3, 4
     - SLVERR, DECERR on a write of a store task
   * - 5, 6
     - SLVERR, DECERR on a descriptor fetch
   * - 7
     - invalid descriptor; ERR_CODE[15:8] gives the number of the first failed check (see Descriptor checks)

A read error arrives with the last beat of its burst, and a write error
with its B response. ERR_CODE, ERR_INDEX and ERR_ADDR hold it from the 5th
cycle after the beat for a read and from the 6th cycle after the response for
a write, or later while errors of other bursts wait ahead of it. The failing
and younger descriptors can still present a new AR or AW in the first two
cycles in which the error is held, and no new one after them. An ABORT that
takes effect before the error is held leaves it unrecorded.

When an error arrives, the block records it and stops the failing
descriptor:

- ERR_CODE, ERR_INDEX and ERR_ADDR record the error of the oldest failing
  descriptor. Until the engine halts, an error of an older descriptor
  replaces the recorded one. Among errors of one descriptor the first is
  kept.
- Descriptors older than the failing one run to completion, with their
  interrupts.
- The failing descriptor and every younger one issue no new burst and no new
  task. Their issued bursts drain as in an abort.
- When every older descriptor has completed and every issued burst has its
  response, the engine halts. STATUS.HALTED and IRQ_STATUS.ERROR are set,
  and CONS_IDX stays at the failing descriptor.

A descriptor younger than one that has failed never reports an error of its
own. An error that meets an older descriptor's store is thus reported against
the descriptor it belongs to, never lost.

An accumulation over input-channel chunks that the failing descriptor had
begun still runs its remaining compute tasks, from whatever the buffers hold
and without new bursts, so that the accumulator ends with no open sum. Its
partial sums are never stored. They are discarded with the rest of the
failing descriptor's work, and its regions and the memory its stores had
written hold undefined data. At the halt the queues, the scoreboard and the
pipelines are clear, as after an abort, so no task of the failing descriptor
holds a slot.

While the engine is halted you have two ways on:

- CTRL.ERR_CLEAR resumes at CONS_IDX. The failing descriptor is fetched again
  and rerun from its first task, so you can rewrite it first. Every
  descriptor behind it is fetched again as well.
- CTRL.ABORT discards the failing descriptor and every younger one (see
  Abort).

ERR_CODE, ERR_INDEX and ERR_ADDR keep their values until the next error.

Abort
-----

Writing CTRL.ABORT sets STATUS.ABORTING. The block then issues no new burst.
Every issued write burst gets all its beats and its response, every read
beat is accepted and dropped, and the queues, the scoreboard and the
pipelines clear. When nothing is outstanding, CONS_IDX takes the value of
PROD_IDX, ABORTING and HALTED clear and IRQ_STATUS.ABORT_DONE is set. The
engine is then idle and fetches the next descriptor that you queue.

Layers in progress are not finished, even an accumulation over input-channel
chunks that has begun, and memory written by the aborted layers is
undefined. Write PROD_IDX only after the abort has finished, because
descriptors queued while it runs are discarded with the rest.

Reset
-----

The reset is synchronous. ``i_rst_n`` must be low at one or more rising edges
of the clock, and one edge is enough. A reset returns every register to its
reset value, empties every queue and pipeline and abandons every AXI
transaction. The contents of the scratchpad, the weight buffer and the
parameter buffer are undefined after reset. While ``i_rst_n`` is low,
``o_apb_pready``, every AXI valid output, ``o_axi_rready`` and
``o_axi_bready`` are low, so no port accepts a transfer. An APB access whose
setup phase falls in the first cycle after ``i_rst_n`` rises completes
normally.

The block has one reset domain, and its AXI port belongs to it. You must
reset the AXI interconnect's slave port together with the block, because
responses to bursts issued before a reset cannot be matched afterwards. To
stop the block in mid-traffic without resetting the interconnect, write
CTRL.ABORT, wait for IRQ_STATUS.ABORT_DONE (or STATUS.BUSY low), and only
then assert reset.

Where requests meet
-------------------

The tables give the outcome wherever two requests can meet on one register,
descriptor, buffer or memory location. Where a section above holds the rule,
the table names it.

.. list-table:: Registers
   :header-rows: 1

   * - Case
     - Outcome
   * - W1C write of an IRQ_STATUS bit in the cycle that the block sets it
     - the bit stays set
   * - IRQ_ENABLE written in the cycle that an IRQ_STATUS bit is set
     - the interrupt outputs follow their formula in every cycle (see Interrupts)
   * - EVENT_CLR of a flag in the cycle that a completing descriptor sets it
     - the flag stays set
   * - EVENT_SET of a flag in the cycle that a starting descriptor consumes it
     - the flag stays set, because the descriptor consumed the earlier setting. In every cycle the new value is ``((old & ~consumed) & ~clr) | hw_set | set``
   * - EVENT_SET of a flag that a waiting descriptor needs
     - the descriptor starts in the next cycle at the earliest, and consumes the flag
   * - CNT_CLEAR in a cycle in which a counter counts
     - the clear wins
   * - APB read in the cycle of a hardware update of the register
     - the read returns the value before the update (see APB registers)
   * - RING_BASE_LO, RING_BASE_HI or RING_SIZE written while CTRL.ENABLE or STATUS.BUSY is set
     - the write is ignored (see APB registers)
   * - ABORT and ERR_CLEAR in one CTRL write
     - the abort starts and ERR_CLEAR is ignored
   * - ERR_CLEAR while STATUS.HALTED is clear
     - ignored, also while an error is recorded and its descriptor still drains
   * - ABORT while an abort runs
     - ignored
   * - ERR_CLEAR while an abort that was written during a halt runs
     - STATUS.HALTED clears at once. The abort still runs to its end and discards the failing descriptor and every younger one

.. list-table:: Ring and descriptors
   :header-rows: 1

   * - Case
     - Outcome
   * - PROD_IDX written during an abort, up to and including the cycle in which the abort ends
     - the write takes effect, and the descriptors it queues are discarded when the abort ends, because CONS_IDX then takes the new PROD_IDX (see Abort)
   * - ABORT in the cycle that a descriptor completes
     - the descriptor completes (CONS_IDX advances, and DONE is set if flagged). No descriptor completes after that cycle
   * - An error of a descriptor in the cycle of its completion
     - the descriptor fails and does not complete
   * - CTRL.ENABLE cleared while descriptors are queued or running
     - no new fetch starts. Descriptors already fetched, or whose fetch has begun, still run (see Descriptor ring)
   * - A ring entry changed after its fetch has started
     - the fetched copy runs (see Descriptor ring)
   * - CTRL.ERR_CLEAR for a failing descriptor with EVENT_WAIT set
     - its first start consumed the flags, so the rerun waits for them again. The same holds for younger descriptors that had started. Set the flags again, or rewrite the descriptors
   * - Abort or error halt while event flags are set
     - EVENT keeps its value. Flags consumed by discarded descriptors stay clear, and those descriptors set no flags (see Fence and events)

.. list-table:: Errors and abort
   :header-rows: 1

   * - Case
     - Outcome
   * - Errors of two bursts in one cycle
     - the older descriptor's error is recorded, and for one descriptor the read error
   * - An invalid descriptor and a burst error in one cycle
     - the older descriptor's error is recorded
   * - An error on a younger descriptor while an older one stores
     - the older one completes. If it fails later, its error replaces the younger one's and the engine halts at the older one (see Errors)
   * - ABORT after an error is recorded and before the halt
     - the abort takes over. The engine does not halt, IRQ_STATUS.ERROR is not set, ABORT_DONE is, and ERR_CODE, ERR_INDEX and ERR_ADDR keep the recorded error. If the halt falls in the cycle of the ABORT write, the engine halts and the abort then runs as from a halt
   * - An error of a burst that drains during an abort
     - not recorded
   * - ABORT while halted
     - the failing descriptor and every younger one are discarded (see Errors)
   * - ERR_CLEAR and a new error
     - cannot meet, because nothing is in flight while the engine is halted
   * - Reset during bursts
     - every transaction is abandoned, and the slave port must be reset with the block (see Reset)

.. list-table:: Scratchpad and memory
   :header-rows: 1

   * - Case
     - Outcome
   * - Two units on one scratchpad bank in one cycle
     - one is granted. The order is free and costs cycles, never data
   * - Pixels of two neighbouring stride-2 F(2x2) tiles in one INT8 word of the OUT region
     - the word is written once, with both pixels (see Output writes)
   * - A load into a region that compute, post-processing or a store still reads, in the same layer or a neighbouring band
     - the load waits (see Layers in flight)
   * - A new layer whose regions or resident tensors overlap an older layer's
     - the region wait holds the new layer's first task (see Layers in flight)
   * - A layer that reads a resident tensor that an older layer writes, without FENCE
     - the reader sees the tensor as written (see Resident tensors)
   * - A region of a layer that overlaps a resident tensor while the tensor is in use
     - not allowed (see Resident tensors). The tensor's contents are then undefined
   * - A layer's source tensor and its own destination tensor share scratchpad words
     - the checks do not refuse it (see Descriptor checks). The order of the layer's loads and stores of those words is free, so the data read there is undefined
   * - A layer's output in memory overlaps bytes that the same layer reads and uses (input, residual, weights or parameters)
     - the order of the layer's loads and stores of those bytes is free, so the data read there is undefined
   * - Two layers access the same memory bytes and at least one of them writes
     - the order is free unless the younger layer has FENCE set. With FENCE, every access of the older layers is complete, write responses included, before the younger one starts (see Fence and events)
