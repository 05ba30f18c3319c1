// Kernel transform types

package pnp_ktx_pkg;
  import pnp_pkg::*;

  // Raw pair block
  localparam int unsigned TAPS = 9;
  localparam int unsigned KERNELS = LANES * LANES;
  localparam int unsigned CHUNK_BYTES = 2 * WBUF_WW / 8;
  localparam int unsigned RAW_CHUNKS = 18;
  localparam int unsigned RAW_BYTES = RAW_CHUNKS * CHUNK_BYTES;
  localparam int unsigned TROW_W = 10;

  // Sparse set: the pair block's chunks, then a tail of the rest
  localparam int unsigned SET_CHUNKS = SPARSE_SET_WORDS / 2;
  localparam int unsigned TAIL_CHUNKS = SET_CHUNKS - RAW_CHUNKS;
  localparam int unsigned TAIL_BYTES = TAIL_CHUNKS * CHUNK_BYTES;
  localparam int unsigned SET_BYTES = RAW_BYTES + TAIL_BYTES;
  localparam int unsigned SEL_BYTES = SPARSE_SEL_WORDS * WBUF_WW / 8;
  localparam int unsigned POS_BYTES = SPARSE_POS_WORDS * WBUF_WW / 8;
  localparam int unsigned CHUNK_W = $clog2(SET_CHUNKS + 1);

  typedef logic signed [7:0] weight_t;
  typedef weight_t [RAW_BYTES-1:0] raw_t;
  typedef weight_t [TAIL_BYTES-1:0] tail_t;
  typedef logic [SET_BYTES*8-1:0] sparse_set_t;
  typedef logic signed [SPARSE_VALUE_W-1:0] sparse_value_t;
  typedef logic signed [TROW_W-1:0] trow_t;
  typedef trow_t [LANES-1:0][LANES-1:0][2:0] trows_t;

  // FP16 datapath
  localparam int unsigned FP_UNITS = KERNELS / 2;
  localparam int unsigned FP_STAGES = 7;
  localparam int unsigned FIX_W = 40;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned SUM_W = FIX_W + 7;
  localparam int unsigned MAG_W = SUM_W - 1;
  localparam int unsigned LZ_W = $clog2(MAG_W + 1);
  localparam int unsigned QUOT_IN_W = 30;
  localparam int unsigned QUOT_W = 26;

  typedef logic [15:0] fp16_t;
  typedef fp16_t [TAPS-1:0] kernel16_t;

  // Transform row coefficient
  typedef struct packed {
    logic nonzero;
    logic negative;
    logic [1:0] shift;
  } coef_t;

  typedef coef_t [2:0] coef_row_t;

  // Tap coefficient per position
  typedef struct packed {
    logic nonzero;
    logic negative;
    logic [2:0] shift;
  } term_coef_t;

  typedef term_coef_t [TAPS-1:0] term_coefs_t;

  // One transform row: integer coefficients times 2^scale, times c6 when sixth is set
  typedef struct packed {
    coef_row_t coef;
    logic signed [2:0] scale;
    logic sixth;
  } trow_fp_t;

  // Pass settings
  typedef struct packed {
    mode_e mode;
    logic fp16;
    logic stride2;
    logic [3:0] tap;
    logic [1:0] round;
    logic sparse;
    logic [LANES-1:0] in_mask;
    logic [LANES-1:0] pair_mask;
    logic sum_clear;
    logic sum_last;
    logic buffer;
  } pass_t;

  // Pair block or sparse set read cycles
  function automatic logic [CHUNK_W-1:0] block_chunks(input mode_e mode, input logic fp16,
                                                      input logic sparse);
    if (sparse) return CHUNK_W'(SET_CHUNKS);
    case (mode)
      MODE_CONV1, MODE_MATMUL: return fp16 ? CHUNK_W'(2) : CHUNK_W'(1);
      MODE_DW: return fp16 ? CHUNK_W'(3) : CHUNK_W'(2);
      default: return fp16 ? CHUNK_W'(RAW_CHUNKS) : CHUNK_W'(RAW_CHUNKS / 2);
    endcase
  endfunction

  function automatic coef_t coef(input int value);
    coef_t c;
    int magnitude;
    magnitude = (value < 0) ? -value : value;
    c.nonzero = (value != 0);
    c.negative = (value < 0);
    c.shift = (magnitude == 4) ? 2'd2 : (magnitude == 2) ? 2'd1 : 2'd0;
    return c;
  endfunction

  function automatic trow_fp_t trow_fp(input int c0, input int c1, input int c2,
                                       input logic signed [2:0] scale, input logic sixth);
    trow_fp_t r;
    r.coef[0] = coef(c0);
    r.coef[1] = coef(c1);
    r.coef[2] = coef(c2);
    r.scale   = 3'(scale);
    r.sixth   = sixth;
    return r;
  endfunction

  // Rows of G and G' in integer form
  // Direct modes use row 0 of F(2x2).
  function automatic trow_fp_t transform_row(input mode_e mode, input logic [2:0] index);
    if (mode == MODE_WINO4) begin
      case (index)
        3'd0: return trow_fp(1, 0, 0, -2, 1'b0);
        3'd1: return trow_fp(-1, -1, -1, 0, 1'b1);
        3'd2: return trow_fp(-1, 1, -1, 0, 1'b1);
        3'd3: return trow_fp(1, 2, 4, -2, 1'b1);
        3'd4: return trow_fp(1, -2, 4, -2, 1'b1);
        default: return trow_fp(0, 0, 1, 0, 1'b0);
      endcase
    end else if (mode == MODE_WINO2) begin
      case (index)
        3'd0: return trow_fp(1, 0, 0, 0, 1'b0);
        3'd1: return trow_fp(1, 1, 1, -1, 1'b0);
        3'd2: return trow_fp(1, -1, 1, -1, 1'b0);
        default: return trow_fp(0, 0, 1, 0, 1'b0);
      endcase
    end
    return trow_fp(1, 0, 0, 0, 1'b0);
  endfunction

  // Row of G' over the three raw kernel rows (or columns) for one phase parity. Parity 0
  // takes raw rows 0 and 2. Parity 1 takes raw row 1 and puts its padding tap in raw row
  // 2, whose values the builder then forces to +0.
  function automatic trow_fp_t phase_row(input logic parity, input logic [1:0] index);
    case (index)
      2'd0: return parity ? trow_fp(0, 1, 0, 0, 1'b0) : trow_fp(1, 0, 0, 0, 1'b0);
      2'd1: return parity ? trow_fp(0, 1, 1, -1, 1'b0) : trow_fp(1, 0, 1, -1, 1'b0);
      2'd2: return parity ? trow_fp(0, 1, -1, -1, 1'b0) : trow_fp(1, 0, -1, -1, 1'b0);
      default: return trow_fp(0, 0, 1, 0, 1'b0);
    endcase
  endfunction

  // Padding taps of a phase
  function automatic logic padding_tap(input logic [1:0] phase, input int t);
    return (phase[1] && (t / 3 == 2)) || (phase[0] && (t % 3 == 2));
  endfunction

  // Taps of a phase
  function automatic logic phase_tap(input logic [1:0] phase, input int t);
    return ((t / 3) % 2 == int'(phase[1])) && ((t % 3) % 2 == int'(phase[0]));
  endfunction

endpackage
