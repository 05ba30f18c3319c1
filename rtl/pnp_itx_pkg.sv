// Input transform types

package pnp_itx_pkg;
  import pnp_pkg::*;

  // Window beats
  localparam int unsigned WIN_BEATS = 3;

  typedef spad_word_t [WIN_BEATS-1:0][ITX_PORTS-1:0] window_t;

  // FP16 lane pairs and latency
  localparam int unsigned FP_PAIR_LANES = 2;
  localparam int unsigned FP_PAIRS = LANES / FP_PAIR_LANES;
  localparam int unsigned FP_LANE_LAT = 4;

  // FP16 window to V latency
  localparam int unsigned FP_WIN_LAT = 1 + FP_PAIRS + FP_LANE_LAT;

  // Fixed-point widths in 2^-24 units
  localparam int unsigned FIX_X_W = 41;
  localparam int unsigned FIX_T_W = 45;
  localparam int unsigned FIX_V_W = 48;

  typedef logic signed [FIX_X_W-1:0] fix_x_t;
  typedef logic signed [FIX_T_W-1:0] fix_t_t;
  typedef logic signed [FIX_V_W-1:0] fix_v_t;

  // Special terms: any NaN, any +inf, any -inf, all terms -0, all terms +0
  typedef struct packed {
    logic nan;
    logic pinf;
    logic ninf;
    logic zneg;
    logic zpos;
  } terms_t;

  // Terms of one FP16 value
  function automatic terms_t terms_of(input logic [15:0] half);
    terms_t t;
    logic   special;
    logic   zero;
    special = (half[14:10] == 5'h1f);
    zero = (half[14:0] == '0);
    t.nan = special & (half[9:0] != '0);
    t.pinf = special & (half[9:0] == '0) & ~half[15];
    t.ninf = special & (half[9:0] == '0) & half[15];
    t.zneg = zero & half[15];
    t.zpos = zero & ~half[15];
    return t;
  endfunction

  // Terms after a negative coefficient
  function automatic terms_t terms_neg(input terms_t a);
    terms_t t;
    t.nan  = a.nan;
    t.pinf = a.ninf;
    t.ninf = a.pinf;
    t.zneg = a.zpos;
    t.zpos = a.zneg;
    return t;
  endfunction

  // Terms of a sum
  function automatic terms_t terms_add(input terms_t a, input terms_t b);
    terms_t t;
    t.nan  = a.nan | b.nan;
    t.pinf = a.pinf | b.pinf;
    t.ninf = a.ninf | b.ninf;
    t.zneg = a.zneg & b.zneg;
    t.zpos = a.zpos & b.zpos;
    return t;
  endfunction

  // Empty term set
  localparam terms_t TERMS_NONE = '{nan: 1'b0, pinf: 1'b0, ninf: 1'b0, zneg: 1'b1, zpos: 1'b1};

  // Exact FP16 value in units of 2^-24, zero for infinities and NaNs
  function automatic fix_x_t fix_of(input logic [15:0] half);
    logic [FIX_X_W-1:0] mag;
    logic [4:0] exponent;
    exponent = half[14:10];
    mag = FIX_X_W'({exponent != 5'd0, half[9:0]});
    if (exponent == 5'h1f) begin
      mag = '0;
    end else if (exponent != 5'd0) begin
      mag = mag << (exponent - 5'd1);
    end
    return half[15] ? -fix_x_t'(mag) : fix_x_t'(mag);
  endfunction

endpackage
