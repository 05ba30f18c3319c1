// Polder-NPU shared types

package pnp_pkg;

  // Bus widths
  localparam int unsigned AXI_AW = 40;
  localparam int unsigned AXI_DW = 256;
  localparam int unsigned AXI_SW = AXI_DW / 8;
  localparam int unsigned AXI_IDW = 4;
  localparam int unsigned APB_AW = 12;
  localparam int unsigned APB_DW = 32;

  // Outstanding bursts
  localparam int unsigned RD_SLOTS = 16;
  localparam int unsigned WR_SLOTS = 8;
  localparam int unsigned BURST_MAX = 16;

  // Activation scratchpad: word a sits in bank a mod 16, line a / 16
  localparam int unsigned SPAD_BANKS = 16;
  localparam int unsigned SPAD_LINES = 4096;
  localparam int unsigned SPAD_WW = 128;
  localparam int unsigned SPAD_AW = 16;
  localparam int unsigned SPAD_LINE_AW = 12;
  localparam int unsigned SPAD_RD_LAT = 2;

  // Scratchpad requester widths
  localparam int unsigned ITX_PORTS = 16;
  localparam int unsigned VPU_WR_PORTS = 4;
  localparam int unsigned VPU_RD_PORTS = 4;
  localparam int unsigned DMA_WR_PORTS = 2;
  localparam int unsigned DMA_RD_PORTS = 2;

  // Weight buffer
  localparam int unsigned WBUF_WW = 256;
  localparam int unsigned WBUF_HALF_WORDS = 4096;
  localparam int unsigned WBUF_AW = 13;
  localparam int unsigned WBUF_RD_LAT = 2;

  // Parameter buffer
  localparam int unsigned PBUF_WW = 256;
  localparam int unsigned PBUF_HALF_WORDS = 128;
  localparam int unsigned PBUF_AW = 8;
  localparam int unsigned PBUF_RD_LAT = 2;
  localparam int unsigned PAR_RECORDS = 256;

  // Compute array
  localparam int unsigned GROUPS = 16;
  localparam int unsigned LANES = 8;
  localparam int unsigned BATCH_MAX = 64;
  localparam int unsigned ACC_ROWS = 64;
  localparam int unsigned ELEM_W = 12;
  localparam int unsigned WREG_W = 12;
  localparam int unsigned PSUM_W = 32;
  localparam int unsigned ACC_W = 36;
  localparam int unsigned WSUM_W = 26;
  localparam int unsigned DRAIN_PX = 4;

  // Two steps to one accumulator row are at least this many steps apart
  localparam int unsigned ACC_RMW_LAT = 4;

  // Fixed latency from a step leaving the input transform to its sums leaving the array
  localparam int unsigned MAC_LAT = 3;
  localparam int unsigned MAC_LAT_FP = 8;

  // An FP16 update holds the accumulator this many cycles longer than an INT8 one
  localparam int unsigned ACC_FP_TAIL = 4;

  // An FP16 step occupies the array for this many cycles
  localparam int unsigned FP_STEP_CYCLES = 4;

  // A requester other than the input transform wins a bank after this many lost cycles
  localparam int unsigned SPAD_AGE_MAX = 8;

  // Sparse set: select words, then three value words per position
  localparam int unsigned SPARSE_SET_WORDS = 52;
  localparam int unsigned SPARSE_SEL_WORDS = 4;
  localparam int unsigned SPARSE_POS_WORDS = 3;
  localparam int unsigned SPARSE_VALUE_W = 12;

  // Ring and descriptor
  localparam int unsigned IDX_W = 12;
  localparam int unsigned DESC_BYTES = 128;
  localparam int unsigned DESC_BEATS = DESC_BYTES / AXI_SW;
  localparam int unsigned DIM_W = 16;

  typedef logic [AXI_AW-1:0] addr_t;
  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [SPAD_AW-1:0] spad_addr_t;
  typedef logic [SPAD_WW-1:0] spad_word_t;
  typedef logic [WBUF_AW-1:0] wbuf_addr_t;
  typedef logic [WBUF_WW-1:0] wbuf_word_t;
  typedef logic [PBUF_AW-1:0] pbuf_addr_t;
  typedef logic [PBUF_WW-1:0] pbuf_word_t;

  // Register offsets (bytes)
  localparam logic [APB_AW-1:0] REG_ID = 12'h000;
  localparam logic [APB_AW-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_AW-1:0] REG_STATUS = 12'h008;
  localparam logic [APB_AW-1:0] REG_RING_BASE_LO = 12'h00C;
  localparam logic [APB_AW-1:0] REG_RING_BASE_HI = 12'h010;
  localparam logic [APB_AW-1:0] REG_RING_SIZE = 12'h014;
  localparam logic [APB_AW-1:0] REG_PROD_IDX = 12'h018;
  localparam logic [APB_AW-1:0] REG_CONS_IDX = 12'h01C;
  localparam logic [APB_AW-1:0] REG_IRQ_STATUS = 12'h020;
  localparam logic [APB_AW-1:0] REG_IRQ_ENABLE = 12'h024;
  localparam logic [APB_AW-1:0] REG_EVENT = 12'h028;
  localparam logic [APB_AW-1:0] REG_EVENT_SET = 12'h02C;
  localparam logic [APB_AW-1:0] REG_EVENT_CLR = 12'h030;
  localparam logic [APB_AW-1:0] REG_ERR_CODE = 12'h040;
  localparam logic [APB_AW-1:0] REG_ERR_INDEX = 12'h044;
  localparam logic [APB_AW-1:0] REG_ERR_ADDR_LO = 12'h048;
  localparam logic [APB_AW-1:0] REG_ERR_ADDR_HI = 12'h04C;
  localparam logic [APB_AW-1:0] REG_CYCLE_LO = 12'h050;
  localparam logic [APB_AW-1:0] REG_CYCLE_HI = 12'h054;
  localparam logic [APB_AW-1:0] REG_MAC_BUSY_LO = 12'h058;
  localparam logic [APB_AW-1:0] REG_MAC_BUSY_HI = 12'h05C;
  localparam logic [APB_AW-1:0] REG_STALL_LOAD = 12'h060;
  localparam logic [APB_AW-1:0] REG_STALL_STORE = 12'h064;
  localparam logic [APB_AW-1:0] REG_STALL_AR = 12'h068;
  localparam logic [APB_AW-1:0] REG_STALL_W = 12'h06C;
  localparam logic [APB_DW-1:0] ID_VALUE = 32'h504E_5031;

  // Layer mode
  typedef enum logic [2:0] {
    MODE_DIRECT = 3'd0,
    MODE_WINO2  = 3'd1,
    MODE_WINO4  = 3'd2,
    MODE_DW     = 3'd3,
    MODE_CONV1  = 3'd4,
    MODE_MATMUL = 3'd5
  } mode_e;

  typedef enum logic [1:0] {
    ACT_NONE  = 2'd0,
    ACT_RELU  = 2'd1,
    ACT_RELU6 = 2'd2,
    ACT_LEAKY = 2'd3
  } act_e;

  typedef enum logic [1:0] {
    POOL_NONE = 2'd0,
    POOL_MAX  = 2'd1,
    POOL_AVG  = 2'd2
  } pool_e;

  // Error codes of ERR_CODE
  typedef enum logic [3:0] {
    ERR_NONE        = 4'd0,
    ERR_RD_SLVERR   = 4'd1,
    ERR_RD_DECERR   = 4'd2,
    ERR_WR_SLVERR   = 4'd3,
    ERR_WR_DECERR   = 4'd4,
    ERR_FETCH_SLV   = 4'd5,
    ERR_FETCH_DEC   = 4'd6,
    ERR_INVALID     = 4'd7
  } err_code_e;

  // Invalid-descriptor checks, reported in ERR_CODE[15:8]
  typedef enum logic [7:0] {
    INV_MODE        = 8'd1,
    INV_FMT_MODE    = 8'd2,
    INV_STRIDE_MODE = 8'd3,
    INV_PAD_MODE    = 8'd4,
    INV_POOL        = 8'd5,
    INV_SIZE        = 8'd6,
    INV_CHANNELS    = 8'd7,
    INV_BAND        = 8'd8,
    INV_BLOCKS      = 8'd9,
    INV_REGION_FIT  = 8'd10,
    INV_OVERLAP     = 8'd11,
    INV_GROUP_FIT   = 8'd12,
    INV_PITCH       = 8'd13,
    INV_STRIP       = 8'd14
  } inval_e;

  // Scoreboard slots
  typedef enum logic [3:0] {
    SLOT_IN0  = 4'd0,
    SLOT_IN1  = 4'd1,
    SLOT_RES0 = 4'd2,
    SLOT_RES1 = 4'd3,
    SLOT_OUT0 = 4'd4,
    SLOT_OUT1 = 4'd5,
    SLOT_WGT0 = 4'd6,
    SLOT_WGT1 = 4'd7,
    SLOT_PAR0 = 4'd8,
    SLOT_PAR1 = 4'd9
  } slot_e;
  localparam int unsigned SLOTS = 10;

  typedef enum logic [1:0] {
    SLOT_FREE  = 2'd0,
    SLOT_DMA   = 2'd1,
    SLOT_READY = 2'd2,
    SLOT_USER  = 2'd3
  } slot_state_e;

  // Scratchpad region in words
  typedef struct packed {
    spad_addr_t base;
    logic [15:0] row_pitch;
    logic [15:0] plane_pitch;
  } region_t;

  // Post-processing settings
  typedef struct packed {
    act_e act;
    pool_e pool;
    logic res_en;
    logic signed [7:0] zp_in;
    logic signed [7:0] zp_out;
    logic signed [7:0] zp_res;
    logic signed [31:0] res_mult;
    logic [5:0] res_shift;
    logic signed [15:0] leaky_mult;
    logic [5:0] leaky_shift;
    logic signed [15:0] relu6_max;
    logic [31:0] fp_leaky;
    logic [31:0] fp_res_scale;
  } post_cfg_t;

  // Decoded descriptor
  typedef struct packed {
    mode_e mode;
    logic mode_bad;
    logic fp16;
    logic stride2;
    logic pad;
    logic keep;
    logic sparse;
    logic stream;
    logic src_spad;
    logic dst_spad;
    logic irq;
    logic fence;
    logic [DIM_W-1:0] in_w;
    logic [DIM_W-1:0] in_h;
    logic [DIM_W-1:0] in_c;
    logic [DIM_W-1:0] out_c;
    logic [7:0] band_rows;
    logic [7:0] blocks;
    logic [7:0] event_wait;
    logic [7:0] event_set;
    addr_t in_addr;
    logic [31:0] in_row_pitch;
    logic [31:0] in_plane_pitch;
    addr_t out_addr;
    logic [31:0] out_row_pitch;
    logic [31:0] out_plane_pitch;
    addr_t res_addr;
    logic [31:0] res_row_pitch;
    logic [31:0] res_plane_pitch;
    addr_t wgt_addr;
    addr_t par_addr;
    post_cfg_t post;
    logic [1:0][SPAD_AW-1:0] in_base;
    logic [15:0] in_rp;
    logic [15:0] in_pp;
    logic [1:0][SPAD_AW-1:0] res_base;
    logic [15:0] res_rp;
    logic [15:0] res_pp;
    logic [1:0][SPAD_AW-1:0] out_base;
    logic [15:0] out_rp;
    logic [15:0] out_pp;
    logic [15:0] strip_tiles;
  } desc_t;

  // Decode the 128-byte descriptor
  function automatic desc_t desc_decode(input logic [DESC_BYTES*8-1:0] raw);
    desc_t d;
    logic [31:0] w[32];
    for (int i = 0; i < 32; i++) begin
      w[i] = raw[i*32+:32];
    end
    d.mode = mode_e'(w[0][2:0]);
    d.mode_bad = w[0][3:0] > 4'd5;
    d.fp16 = w[0][4];
    d.stride2 = w[0][5];
    d.pad = w[0][6];
    d.keep = w[0][7];
    d.sparse = w[0][18];
    d.post.act = act_e'(w[0][9:8]);
    d.post.pool = pool_e'(w[0][11:10]);
    d.post.res_en = w[0][12];
    d.stream = w[0][13];
    d.src_spad = w[0][14];
    d.dst_spad = w[0][15];
    d.irq = w[0][16];
    d.fence = w[0][17];
    d.in_w = w[1][15:0];
    d.in_h = w[1][31:16];
    d.in_c = w[2][15:0];
    d.out_c = w[2][31:16];
    d.band_rows = w[3][7:0];
    d.blocks = w[3][15:8];
    d.event_wait = w[3][23:16];
    d.event_set = w[3][31:24];
    d.in_addr = {w[5][7:0], w[4]};
    d.in_row_pitch = w[6];
    d.in_plane_pitch = w[7];
    d.out_addr = {w[9][7:0], w[8]};
    d.out_row_pitch = w[10];
    d.out_plane_pitch = w[11];
    d.res_addr = {w[13][7:0], w[12]};
    d.res_row_pitch = w[14];
    d.res_plane_pitch = w[15];
    d.wgt_addr = {w[17][7:0], w[16]};
    d.par_addr = {w[19][7:0], w[18]};
    d.post.zp_in = w[20][7:0];
    d.post.zp_out = w[20][15:8];
    d.post.zp_res = w[20][23:16];
    d.post.res_mult = w[21];
    d.post.res_shift = w[22][5:0];
    d.post.leaky_shift = w[22][13:8];
    d.post.leaky_mult = w[22][31:16];
    d.post.relu6_max = w[23][15:0];
    d.strip_tiles = w[23][31:16];
    d.post.fp_leaky = w[24];
    d.post.fp_res_scale = w[25];
    d.in_base[0] = w[26][15:0];
    d.in_base[1] = w[26][31:16];
    d.in_rp = w[27][15:0];
    d.in_pp = w[27][31:16];
    d.res_base[0] = w[28][15:0];
    d.res_base[1] = w[28][31:16];
    d.res_rp = w[29][15:0];
    d.res_pp = w[29][31:16];
    d.out_base[0] = w[30][15:0];
    d.out_base[1] = w[30][31:16];
    d.out_rp = w[31][15:0];
    d.out_pp = w[31][31:16];
    return d;
  endfunction

  // DMA tasks
  typedef enum logic [1:0] {
    TASK_LOAD_ACT = 2'd0,
    TASK_LOAD_WGT = 2'd1,
    TASK_LOAD_PAR = 2'd2,
    TASK_STORE    = 2'd3
  } task_kind_e;

  // One load or store. Activation moves are pixel boxes: plane p, row r, column c
  // of the box is image pixel (x0 + c, y0 + r) of channel block p, and scratchpad
  // word sp.base + p*sp.plane_pitch + r*sp.row_pitch + c/2 (INT8) or + c (FP16).
  // Pixels outside the image read as pad_value. Weight and parameter loads are
  // linear: lin_words 32-byte words from ext_addr to buffer word lin_dst.
  typedef struct packed {
    task_kind_e kind;
    idx_t desc_idx;
    slot_e slot;
    logic fp16;
    logic spad_ext;
    logic desc_last;
    addr_t ext_addr;
    logic [31:0] ext_row_pitch;
    logic [31:0] ext_plane_pitch;
    logic signed [DIM_W:0] x0;
    logic signed [DIM_W:0] y0;
    logic [DIM_W-1:0] img_w;
    logic [DIM_W-1:0] img_h;
    logic [DIM_W-1:0] cols;
    logic [DIM_W-1:0] rows;
    logic [10:0] planes;
    logic [15:0] pad_value;
    region_t sp;
    logic [13:0] lin_words;
    logic [WBUF_AW-1:0] lin_dst;
  } dma_task_t;

  // One array step: one tile of one pass. In F(4x4) round is the position
  // round; in stride-2 F(2x2) it is the phase 2*p + q, and the tile reads
  // region rows iy + p + 2*a and columns ix + q + 2*b (a, b = 0..3).
  // A sparse step reads the pair's second block from pair_base with
  // pair_mask; with pair_mask zero that plane is not read.
  typedef struct packed {
    mode_e mode;
    logic fp16;
    logic stride2;
    logic sparse;
    logic [1:0] round;
    logic [LANES-1:0] lane_mask;
    logic [LANES-1:0] pair_mask;
    spad_addr_t plane_base;
    spad_addr_t pair_base;
    logic [15:0] row_pitch;
    logic [12:0] ix;
    logic [10:0] iy;
    logic [12:0] ox;
    logic [10:0] oy;
    logic [5:0] row;
    logic buffer;
    logic add;
    logic swap;
    logic acc_last;
    logic task_last;
    logic idle;
  } step_t;

  // Weight set request for one pass; round as in step_t
  typedef struct packed {
    mode_e mode;
    logic fp16;
    // Stride-2 layer; with MODE_WINO2 the round is the phase
    logic stride2;
    // Sparse set of a pair of input blocks; in_mask and pair_mask are their lanes
    logic sparse;
    logic half;
    logic [WBUF_AW-2:0] word;
    logic [3:0] tap;
    logic [1:0] round;
    logic [LANES-1:0] in_mask;
    logic [LANES-1:0] pair_mask;
    logic sum_clear;
    logic sum_last;
    logic buffer;
  } kreq_t;

  // Drain job of one accumulation
  typedef struct packed {
    logic buffer;
    mode_e mode;
    logic fp16;
    logic stride2;
    logic sparse;
    logic [6:0] tiles;
    logic [10:0] tile_cols;
    logic pool_pairs;
    post_cfg_t post;
    idx_t desc_idx;
    logic out_half;
    region_t out_region;
    logic [10:0] out_plane;
    logic res_half;
    region_t res_region;
    logic [10:0] res_plane;
    logic par_half;
    logic [6:0] par_word;
    logic [LANES-1:0] out_mask;
    logic out_last;
    logic res_last;
    logic par_last;
  } job_t;

  typedef logic signed [WREG_W-1:0] wreg_t;
  typedef logic signed [PSUM_W-1:0] psum_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [WSUM_W-1:0] wsum_t;

  typedef logic signed [ELEM_W-1:0] elem_t;

  // Array operand: an INT8 value sign-extended from ELEM_W (inputs) or WREG_W
  // (weights) bits, or the bits of an FP32 value in FP16 layers
  typedef logic [31:0] opnd_t;

  typedef opnd_t [GROUPS-1:0][LANES-1:0] vin_t;
  typedef opnd_t [LANES-1:0][LANES-1:0] wset_t;

  // Sparse steps: V of the pair's second block, and per cell (output lane,
  // input lane) the select of that block. Zero in every other mode.
  typedef elem_t [GROUPS-1:0][LANES-1:0] vpair_t;
  typedef logic [LANES-1:0][LANES-1:0] wsel_t;
  typedef psum_t [GROUPS-1:0][LANES-1:0] psums_t;
  typedef wsum_t [LANES-1:0] wsums_t;

  // Drain beat: four output pixels by eight channels. In a row beat the
  // pixels are (x..x+3, y); in a quad beat (x, y), (x+1, y), (x, y+1), (x+1, y+1).
  // A stride-2 F(2x2) beat is a row beat of three pixels (x..x+2, y), with
  // data[3] zero. An FP16 beat is one pixel (x, y) in data[0], as FP32 bits
  // in [31:0].
  typedef struct packed {
    acc_t [DRAIN_PX-1:0][LANES-1:0] data;
    logic [12:0] x;
    logic [10:0] y;
    logic quad;
    logic first;
    logic last;
    job_t job;
  } drain_t;

endpackage
