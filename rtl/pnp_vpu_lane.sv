// Post-processing lane of one pixel and channel

module pnp_vpu_lane
  import pnp_pkg::*;
#(
    localparam int unsigned CORR_W  = 35,
    localparam int unsigned CLAMP_W = 34
) (
    input logic i_clk,
    input logic signed [ACC_W-1:0] i_acc,
    input logic signed [7:0] i_res,
    input logic signed [CORR_W-1:0] i_corr,
    input logic signed [7:0] i_zp_res,
    input logic signed [31:0] i_res_mult,
    input logic signed [31:0] i_mult,
    input logic [5:0] i_res_shift_first,
    input logic [5:0] i_res_shift_last,
    input logic [5:0] i_shift_first,
    input logic [5:0] i_shift_last,
    input logic i_res_en,
    input logic signed [15:0] i_leaky_mult,
    input logic [5:0] i_leaky_shift_first,
    input logic [5:0] i_leaky_shift_last,
    input act_e i_act,
    input logic signed [15:0] i_relu6_max,
    input logic signed [7:0] i_zp_out,
    input logic i_keep,
    output logic signed [7:0] o_q
);

  localparam logic signed [31:0] INT32_MAX = 32'sh7fff_ffff;
  localparam logic signed [31:0] INT32_MIN = -32'sh8000_0000;

  typedef logic signed [CLAMP_W-1:0] clamp_t;
  localparam logic signed [64:0] CLAMP_MAX = (65'sd1 <<< (CLAMP_W - 1)) - 65'sd1;
  localparam logic signed [64:0] CLAMP_MIN = -(65'sd1 <<< (CLAMP_W - 1));

  // Zero-point term and bias
  logic signed [ACC_W:0] sum_r;
  logic signed [8:0] res_diff_r;

  // Requantization product in 16-bit pieces
  logic signed [31:0] t_r;
  logic [31:0] pp_ll_r;
  logic signed [32:0] pp_lh_r;
  logic signed [32:0] pp_hl_r;
  logic signed [31:0] pp_hh_r;
  logic [31:0] pp_ll_d_r;
  logic signed [31:0] pp_hh_d_r;
  logic signed [33:0] mid_r;
  logic [32:0] lo_r;
  logic signed [32:0] hi_r;
  logic signed [63:0] prod_r;
  clamp_t q_r;
  logic signed [31:0] y_r;

  // Residual term
  logic signed [25:0] res_lo_r;
  logic signed [24:0] res_hi_r;
  logic signed [40:0] res_prod_r;
  clamp_t res_q_r;
  clamp_t res_r[4];

  // Residual add, activation and output
  logic signed [CLAMP_W:0] y_sum_r;
  logic signed [31:0] y_res_r;
  logic signed [32:0] leaky_lo_r;
  logic signed [31:0] leaky_hi_r;
  logic signed [48:0] leaky_prod_r;
  clamp_t leaky_q_r;
  logic signed [31:0] y_keep_r[3];
  logic signed [31:0] relu;
  logic signed [31:0] leaky;
  logic signed [31:0] y_act_r;
  logic signed [32:0] out_sum_r;
  logic keep_r;
  logic signed [7:0] q_out_r;
  logic signed [7:0] q_wait_r[3];

  // Shift right by s - 1 (or not at all for s = 0) and clamp to 34 bits.
  // Values past the clamp saturate to the same int32 limit after the final step.
  function automatic clamp_t shift_clamp(input logic signed [64:0] value, input logic [5:0] s);
    logic signed [64:0] shifted;
    logic [5:0] amount;
    amount  = (s == '0) ? 6'd0 : s - 6'd1;
    shifted = value >>> amount;
    if (shifted[64:CLAMP_W-1] != {(66 - CLAMP_W) {shifted[64]}}) begin
      return shifted[64] ? clamp_t'(CLAMP_MIN) : clamp_t'(CLAMP_MAX);
    end
    return clamp_t'(shifted);
  endfunction

  // Finish the rounding shift: (q + 1) >>> 1 equals (v + 2^(s-1)) >>> s
  function automatic clamp_t round_last(input clamp_t q, input logic [5:0] s);
    logic signed [CLAMP_W:0] inc;
    inc = (CLAMP_W + 1)'(q) + (CLAMP_W + 1)'(1);
    return (s == '0) ? q : clamp_t'(inc >>> 1);
  endfunction

  // Saturate by the bits above bit 31, which must all equal the sign
  function automatic logic signed [31:0] sat32(input logic signed [CLAMP_W:0] value);
    if (value[CLAMP_W:31] != {(CLAMP_W - 30) {value[CLAMP_W]}}) begin
      return value[CLAMP_W] ? INT32_MIN : INT32_MAX;
    end
    return 32'(value);
  endfunction

  // Stage 1: zero-point term and bias, residual zero point
  always_ff @(posedge i_clk) begin
    sum_r <= (ACC_W + 1)'(i_acc) + (ACC_W + 1)'(i_corr);
    res_diff_r <= 9'(i_res) - 9'(i_zp_res);
  end

  // Stage 2: saturate, residual partial products
  always_ff @(posedge i_clk) begin
    if (sum_r[ACC_W:31] != {(ACC_W - 30) {sum_r[ACC_W]}}) begin
      t_r <= sum_r[ACC_W] ? INT32_MIN : INT32_MAX;
    end else begin
      t_r <= 32'(sum_r);
    end
    res_lo_r <= 26'(res_diff_r) * $signed({1'b0, i_res_mult[15:0]});
    res_hi_r <= 25'(res_diff_r) * 25'($signed(i_res_mult[31:16]));
  end

  // Stage 3: 16x16 partial products, residual product
  always_ff @(posedge i_clk) begin
    pp_ll_r <= t_r[15:0] * i_mult[15:0];
    pp_lh_r <= $signed({1'b0, t_r[15:0]}) * 33'($signed(i_mult[31:16]));
    pp_hl_r <= 33'($signed(t_r[31:16])) * $signed({1'b0, i_mult[15:0]});
    pp_hh_r <= 32'($signed(t_r[31:16])) * 32'($signed(i_mult[31:16]));
    res_prod_r <= (41'(res_hi_r) <<< 16) + 41'(res_lo_r);
  end

  // Stage 4: middle terms, residual rounding shift
  always_ff @(posedge i_clk) begin
    mid_r <= 34'(pp_lh_r) + 34'(pp_hl_r);
    pp_ll_d_r <= pp_ll_r;
    pp_hh_d_r <= pp_hh_r;
    res_q_r <= shift_clamp(65'(res_prod_r), i_res_shift_first);
  end

  // Stage 5: low and high halves
  always_ff @(posedge i_clk) begin
    lo_r <= 33'(pp_ll_d_r) + {1'b0, mid_r[15:0], 16'b0};
    hi_r <= 33'(pp_hh_d_r) + 33'(mid_r >>> 16);
    res_r[0] <= round_last(res_q_r, i_res_shift_last);
  end

  // Stage 6: carry into the high half
  always_ff @(posedge i_clk) begin
    prod_r   <= {32'(hi_r + 33'(lo_r[32])), lo_r[31:0]};
    res_r[1] <= res_r[0];
  end

  // Stages 7 and 8: rounding shift and saturation
  always_ff @(posedge i_clk) begin
    q_r <= shift_clamp(65'(prod_r), i_shift_first);
    res_r[2] <= res_r[1];
    y_r <= sat32((CLAMP_W + 1)'(round_last(q_r, i_shift_last)));
    res_r[3] <= i_res_en ? res_r[2] : '0;
  end

  // Stages 9 and 10: residual add, then saturation. Without a residual the
  // term is zero, and a value already in the int32 range passes unchanged.
  always_ff @(posedge i_clk) begin
    y_sum_r <= (CLAMP_W + 1)'(y_r) + (CLAMP_W + 1)'(res_r[3]);
    y_res_r <= sat32(y_sum_r);
  end

  // Stages 11 to 13: leaky slope product and its rounding shift
  always_ff @(posedge i_clk) begin
    leaky_lo_r <= $signed({1'b0, y_res_r[15:0]}) * 33'(i_leaky_mult);
    leaky_hi_r <= 32'($signed(y_res_r[31:16])) * 32'(i_leaky_mult);
    y_keep_r[0] <= y_res_r;
    leaky_prod_r <= (49'(leaky_hi_r) <<< 16) + 49'(leaky_lo_r);
    y_keep_r[1] <= y_keep_r[0];
    leaky_q_r <= shift_clamp(65'(leaky_prod_r), i_leaky_shift_first);
    y_keep_r[2] <= y_keep_r[1];
  end

  // Stage 14: activation
  assign relu  = y_keep_r[2][31] ? 32'sd0 : y_keep_r[2];
  assign leaky = sat32((CLAMP_W + 1)'(round_last(leaky_q_r, i_leaky_shift_last)));

  always_ff @(posedge i_clk) begin
    case (i_act)
      ACT_RELU:  y_act_r <= relu;
      ACT_RELU6: y_act_r <= (relu > 32'(i_relu6_max)) ? 32'(i_relu6_max) : relu;
      ACT_LEAKY: y_act_r <= y_keep_r[2][31] ? leaky : y_keep_r[2];
      default:   y_act_r <= y_keep_r[2];
    endcase
  end

  // Stage 15: output zero point
  always_ff @(posedge i_clk) begin
    out_sum_r <= 33'(y_act_r) + 33'(i_zp_out);
    keep_r <= i_keep;
  end

  // Stage 16: saturation
  always_ff @(posedge i_clk) begin
    if (!keep_r) begin
      q_out_r <= '0;
    end else if (out_sum_r > 33'sd127) begin
      q_out_r <= 8'sd127;
    end else if (out_sum_r < -33'sd128) begin
      q_out_r <= -8'sd128;
    end else begin
      q_out_r <= 8'(out_sum_r);
    end
  end

  // Stages 17 to 19: wait for the FP16 lanes, whose adders and multipliers take longer
  always_ff @(posedge i_clk) begin
    q_wait_r[0] <= q_out_r;
    q_wait_r[1] <= q_wait_r[0];
    q_wait_r[2] <= q_wait_r[1];
  end

  assign o_q = q_wait_r[2];

endmodule
