// Post-processing lane of one pixel and channel

module pnp_vpu_lane
  import pnp_pkg::*;
#(
    localparam int unsigned CORR_W = 35,
    localparam int unsigned CLAMP_W = 34,
    localparam int unsigned ADD_LOW_W = 16,
    localparam int unsigned SUM_HIGH_W = ACC_W + 1 - ADD_LOW_W,
    localparam int unsigned MID_HIGH_W = 34 - ADD_LOW_W,
    localparam int unsigned HI_HIGH_W = 33 - ADD_LOW_W,
    localparam int unsigned ADD_HIGH_W = CLAMP_W + 1 - ADD_LOW_W,
    localparam int unsigned OUT_HIGH_W = 33 - ADD_LOW_W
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
  logic [ADD_LOW_W:0] sum_low;
  logic [ADD_LOW_W-1:0] sum_low_r;
  logic sum_carry_r;
  (* keep = "true" *) logic [SUM_HIGH_W-1:0] sum_high_r;
  (* keep = "true" *) logic [SUM_HIGH_W-1:0] sum_high_inc_r;
  logic signed [ACC_W:0] sum;
  logic signed [8:0] res_diff_r;

  // Requantization product in 16-bit pieces
  logic signed [31:0] t_r;
  logic [31:0] pp_ll_r;
  logic signed [32:0] pp_lh_r;
  logic signed [32:0] pp_hl_r;
  logic signed [31:0] pp_hh_r;
  logic [31:0] pp_ll_d_r;
  logic signed [31:0] pp_hh_d_r;
  logic [ADD_LOW_W:0] mid_low;
  (* keep = "true" *) logic [MID_HIGH_W-1:0] mid_high;
  (* keep = "true" *) logic [MID_HIGH_W-1:0] mid_high_inc;
  logic signed [33:0] mid_r;
  logic [32:0] lo_r;
  logic [ADD_LOW_W:0] hi_low;
  (* keep = "true" *) logic [HI_HIGH_W-1:0] hi_high;
  (* keep = "true" *) logic [HI_HIGH_W-1:0] hi_high_inc;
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
  logic [ADD_LOW_W:0] y_low;
  logic signed [ADD_HIGH_W-1:0] y_upper;
  logic signed [ADD_HIGH_W-1:0] res_upper;
  logic [ADD_LOW_W-1:0] y_low_r;
  logic y_carry_r;
  (* keep = "true" *) logic [ADD_HIGH_W-1:0] y_high_r;
  (* keep = "true" *) logic [ADD_HIGH_W-1:0] y_high_inc_r;
  logic signed [31:0] y_res_r;
  logic signed [32:0] leaky_lo_r;
  logic signed [31:0] leaky_hi_r;
  logic signed [48:0] leaky_prod_r;
  clamp_t leaky_q_r;
  logic signed [31:0] y_keep_r[3];
  logic signed [31:0] relu;
  logic signed [31:0] leaky;
  logic signed [31:0] y_act_r;
  logic [ADD_LOW_W:0] out_low;
  logic [ADD_LOW_W-1:0] out_low_r;
  logic out_carry_r;
  (* keep = "true" *) logic [OUT_HIGH_W-1:0] out_high_r;
  (* keep = "true" *) logic [OUT_HIGH_W-1:0] out_high_inc_r;
  logic signed [32:0] out_sum;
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

  // Stage 1: zero-point term and bias by carry select, residual zero point.
  // Every wide add below is split at bit 16 with both upper halves held under
  // keep, or synthesis merges them into one adder behind the low carry and
  // builds it as a ripple chain across the full width.
  assign sum_low = {1'b0, i_acc[ADD_LOW_W-1:0]} + {1'b0, i_corr[ADD_LOW_W-1:0]};

  always_ff @(posedge i_clk) begin
    sum_low_r <= sum_low[ADD_LOW_W-1:0];
    sum_carry_r <= sum_low[ADD_LOW_W];
    sum_high_r <= SUM_HIGH_W'(i_acc >>> ADD_LOW_W) + SUM_HIGH_W'(i_corr >>> ADD_LOW_W);
    sum_high_inc_r <= SUM_HIGH_W'(i_acc >>> ADD_LOW_W) + SUM_HIGH_W'(i_corr >>> ADD_LOW_W) +
        SUM_HIGH_W'(1);
    res_diff_r <= 9'(i_res) - 9'(i_zp_res);
  end

  // Stage 2: pick the upper half and saturate, residual partial products
  assign sum = {sum_carry_r ? sum_high_inc_r : sum_high_r, sum_low_r};

  always_ff @(posedge i_clk) begin
    if (sum[ACC_W:31] != {(ACC_W - 30) {sum[ACC_W]}}) begin
      t_r <= sum[ACC_W] ? INT32_MIN : INT32_MAX;
    end else begin
      t_r <= 32'(sum);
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

  // Stage 4: middle terms by carry select, residual rounding shift
  assign mid_low = {1'b0, pp_lh_r[ADD_LOW_W-1:0]} + {1'b0, pp_hl_r[ADD_LOW_W-1:0]};
  assign mid_high = MID_HIGH_W'(pp_lh_r >>> ADD_LOW_W) + MID_HIGH_W'(pp_hl_r >>> ADD_LOW_W);
  assign mid_high_inc = MID_HIGH_W'(pp_lh_r >>> ADD_LOW_W) + MID_HIGH_W'(pp_hl_r >>> ADD_LOW_W) +
      MID_HIGH_W'(1);

  always_ff @(posedge i_clk) begin
    mid_r <= {mid_low[ADD_LOW_W] ? mid_high_inc : mid_high, mid_low[ADD_LOW_W-1:0]};
    pp_ll_d_r <= pp_ll_r;
    pp_hh_d_r <= pp_hh_r;
    res_q_r <= shift_clamp(65'(res_prod_r), i_res_shift_first);
  end

  // Stage 5: low and high halves, the high one by carry select
  assign hi_low = {1'b0, pp_hh_d_r[ADD_LOW_W-1:0]} + {1'b0, mid_r[2*ADD_LOW_W-1:ADD_LOW_W]};
  assign hi_high = HI_HIGH_W'(pp_hh_d_r >>> ADD_LOW_W) + HI_HIGH_W'(mid_r >>> (2 * ADD_LOW_W));
  assign hi_high_inc = HI_HIGH_W'(pp_hh_d_r >>> ADD_LOW_W) +
      HI_HIGH_W'(mid_r >>> (2 * ADD_LOW_W)) + HI_HIGH_W'(1);

  always_ff @(posedge i_clk) begin
    lo_r <= 33'(pp_ll_d_r) + {1'b0, mid_r[15:0], 16'b0};
    hi_r <= {hi_low[ADD_LOW_W] ? hi_high_inc : hi_high, hi_low[ADD_LOW_W-1:0]};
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

  // Stage 9: residual add by carry select
  assign y_low = {1'b0, y_r[ADD_LOW_W-1:0]} + {1'b0, res_r[3][ADD_LOW_W-1:0]};
  assign y_upper = ADD_HIGH_W'(y_r >>> ADD_LOW_W);
  assign res_upper = ADD_HIGH_W'(res_r[3] >>> ADD_LOW_W);

  always_ff @(posedge i_clk) begin
    y_low_r <= y_low[ADD_LOW_W-1:0];
    y_carry_r <= y_low[ADD_LOW_W];
    y_high_r <= y_upper + res_upper;
    y_high_inc_r <= y_upper + res_upper + ADD_HIGH_W'(1);
  end

  // Stage 10: pick the upper half and saturate. Without a residual the term is
  // zero, and a value already in the int32 range passes unchanged.
  always_ff @(posedge i_clk) begin
    y_res_r <= sat32({y_carry_r ? y_high_inc_r : y_high_r, y_low_r});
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

  // Stage 15: output zero point by carry select
  assign out_low = {1'b0, y_act_r[ADD_LOW_W-1:0]} + {1'b0, ADD_LOW_W'(i_zp_out)};

  always_ff @(posedge i_clk) begin
    out_low_r <= out_low[ADD_LOW_W-1:0];
    out_carry_r <= out_low[ADD_LOW_W];
    out_high_r <= OUT_HIGH_W'(y_act_r >>> ADD_LOW_W) - OUT_HIGH_W'(i_zp_out[7]);
    out_high_inc_r <= OUT_HIGH_W'(y_act_r >>> ADD_LOW_W) - OUT_HIGH_W'(i_zp_out[7]) +
        OUT_HIGH_W'(1);
    keep_r <= i_keep;
  end

  // Stage 16: pick the upper half and saturate
  assign out_sum = {out_carry_r ? out_high_inc_r : out_high_r, out_low_r};

  always_ff @(posedge i_clk) begin
    if (!keep_r) begin
      q_out_r <= '0;
    end else if (out_sum > 33'sd127) begin
      q_out_r <= 8'sd127;
    end else if (out_sum < -33'sd128) begin
      q_out_r <= -8'sd128;
    end else begin
      q_out_r <= 8'(out_sum);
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
