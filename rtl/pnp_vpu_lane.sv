// Post-processing lane of one pixel and channel

module pnp_vpu_lane
  import pnp_pkg::*;
#(
    localparam int unsigned CORR_W = 35,
    localparam int unsigned CLAMP_W = 34,
    localparam int unsigned ADD_LOW_W = 16,
    localparam int unsigned SUM_W = ACC_W + 1,
    localparam int unsigned MID_W = 34,
    localparam int unsigned HI_W = 33,
    localparam int unsigned RES_ADD_W = CLAMP_W + 1,
    localparam int unsigned OUT_W = 33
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
    input logic [5:0] i_shift_amount,
    input logic i_shift_round,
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
  logic signed [SUM_W-1:0] sum;
  logic signed [8:0] res_diff_r;

  // Requantization product in 16x8 pieces, joined to 16x16 pieces
  logic signed [31:0] t_r;
  logic [23:0] pc_ll_low_r;
  logic [23:0] pc_ll_high_r;
  logic [23:0] pc_lh_low_r;
  logic signed [24:0] pc_lh_high_r;
  logic signed [24:0] pc_hl_low_r;
  logic signed [24:0] pc_hl_high_r;
  logic signed [24:0] pc_hh_low_r;
  logic signed [23:0] pc_hh_high_r;
  logic [31:0] pp_ll_r;
  logic signed [32:0] pp_lh_r;
  logic signed [32:0] pp_hl_r;
  logic signed [31:0] pp_hh_r;
  logic [31:0] pp_ll_d_r;
  logic signed [31:0] pp_hh_d_r;
  logic [MID_W-1:0] mid;
  logic signed [MID_W-1:0] mid_r;
  logic [32:0] lo_r;
  logic [HI_W-1:0] hi;
  logic signed [HI_W-1:0] hi_r;
  logic signed [63:0] prod_r;
  clamp_t q_r;
  logic signed [31:0] y_r;

  // Residual term
  logic signed [17:0] rc_lo_low_r;
  logic signed [17:0] rc_lo_high_r;
  logic signed [17:0] rc_hi_low_r;
  logic signed [16:0] rc_hi_high_r;
  logic signed [25:0] res_lo_r;
  logic signed [24:0] res_hi_r;
  logic signed [40:0] res_prod_r;
  clamp_t res_q_r;
  clamp_t res_r[4];

  // Residual add, activation and output
  logic signed [RES_ADD_W-1:0] y_sum;
  logic signed [31:0] y_res_r;
  logic [23:0] lc_lo_low_r;
  logic signed [24:0] lc_lo_high_r;
  logic signed [24:0] lc_hi_low_r;
  logic signed [23:0] lc_hi_high_r;
  logic signed [32:0] leaky_lo_r;
  logic signed [31:0] leaky_hi_r;
  logic signed [48:0] leaky_prod_r;
  clamp_t leaky_q_r;
  logic signed [31:0] y_keep_r[4];
  logic signed [31:0] relu;
  logic signed [31:0] leaky;
  logic signed [31:0] y_act_r;
  logic signed [OUT_W-1:0] out_sum;
  logic keep_r;
  logic signed [7:0] q_out_r;
  logic signed [7:0] q_wait_r;

  // Shift right by the first step's amount and clamp to 34 bits. Values past
  // the clamp saturate to the same int32 limit after the final step.
  function automatic clamp_t shift_clamp(input logic signed [64:0] value, input logic [5:0] amount);
    logic signed [64:0] shifted;
    shifted = value >>> amount;
    if (shifted[64:CLAMP_W-1] != {(66 - CLAMP_W) {shifted[64]}}) begin
      return shifted[64] ? clamp_t'(CLAMP_MIN) : clamp_t'(CLAMP_MAX);
    end
    return clamp_t'(shifted);
  endfunction

  // Take s - 1 first for a shift s above zero, and nothing for s = 0
  function automatic logic [5:0] first_amount(input logic [5:0] s);
    return (s == '0) ? 6'd0 : s - 6'd1;
  endfunction

  // Finish a rounding shift: (q + 1) >>> 1 equals (v + 2^(s-1)) >>> s
  function automatic clamp_t round_last(input clamp_t q, input logic round);
    logic signed [CLAMP_W:0] inc;
    inc = (CLAMP_W + 1)'(q) + (CLAMP_W + 1)'(1);
    return round ? clamp_t'(inc >>> 1) : q;
  endfunction

  // Saturate by the bits above bit 31, which must all equal the sign
  function automatic logic signed [31:0] sat32(input logic signed [CLAMP_W:0] value);
    if (value[CLAMP_W:31] != {(CLAMP_W - 30) {value[CLAMP_W]}}) begin
      return value[CLAMP_W] ? INT32_MIN : INT32_MAX;
    end
    return 32'(value);
  endfunction

  // Stage 1: zero-point term and bias, residual zero point
  pnp_csel_add #(
      .WIDTH(SUM_W),
      .LOW_W(ADD_LOW_W),
      .REGISTERED(1'b1)
  ) u_sum_add (
      .i_clk(i_clk),
      .i_a  (SUM_W'(i_acc)),
      .i_b  (SUM_W'(i_corr)),
      .o_sum(sum)
  );

  always_ff @(posedge i_clk) begin
    res_diff_r <= 9'(i_res) - 9'(i_zp_res);
  end

  // Stage 2: saturate, residual 9x8 partial products
  always_ff @(posedge i_clk) begin
    if (sum[SUM_W-1:31] != {(SUM_W - 31) {sum[SUM_W-1]}}) begin
      t_r <= sum[SUM_W-1] ? INT32_MIN : INT32_MAX;
    end else begin
      t_r <= 32'(sum);
    end
    rc_lo_low_r  <= 18'(res_diff_r) * $signed({1'b0, i_res_mult[7:0]});
    rc_lo_high_r <= 18'(res_diff_r) * $signed({1'b0, i_res_mult[15:8]});
    rc_hi_low_r  <= 18'(res_diff_r) * $signed({1'b0, i_res_mult[23:16]});
    rc_hi_high_r <= 17'(res_diff_r) * 17'($signed(i_res_mult[31:24]));
  end

  // Stage 3: 16x8 partial products by the multiplier's bytes, residual halves
  always_ff @(posedge i_clk) begin
    pc_ll_low_r <= t_r[15:0] * i_mult[7:0];
    pc_ll_high_r <= t_r[15:0] * i_mult[15:8];
    pc_lh_low_r <= t_r[15:0] * i_mult[23:16];
    pc_lh_high_r <= $signed({1'b0, t_r[15:0]}) * 25'($signed(i_mult[31:24]));
    pc_hl_low_r <= 25'($signed(t_r[31:16])) * $signed({1'b0, i_mult[7:0]});
    pc_hl_high_r <= 25'($signed(t_r[31:16])) * $signed({1'b0, i_mult[15:8]});
    pc_hh_low_r <= 25'($signed(t_r[31:16])) * $signed({1'b0, i_mult[23:16]});
    pc_hh_high_r <= 24'($signed(t_r[31:16])) * 24'($signed(i_mult[31:24]));
    res_lo_r <= 26'(rc_lo_low_r) + (26'(rc_lo_high_r) <<< 8);
    res_hi_r <= 25'(rc_hi_low_r) + (25'(rc_hi_high_r) <<< 8);
  end

  // Stage 4: join byte pairs into 16x16 pieces, residual product
  always_ff @(posedge i_clk) begin
    pp_ll_r <= 32'(pc_ll_low_r) + (32'(pc_ll_high_r) << 8);
    pp_lh_r <= 33'(pc_lh_low_r) + (33'(pc_lh_high_r) <<< 8);
    pp_hl_r <= 33'(pc_hl_low_r) + (33'(pc_hl_high_r) <<< 8);
    pp_hh_r <= 32'(pc_hh_low_r) + (32'(pc_hh_high_r) <<< 8);
    res_prod_r <= (41'(res_hi_r) <<< 16) + 41'(res_lo_r);
  end

  // Stage 5: middle terms, residual shift
  pnp_csel_add #(
      .WIDTH(MID_W),
      .LOW_W(ADD_LOW_W)
  ) u_mid_add (
      .i_clk(i_clk),
      .i_a  (MID_W'(pp_lh_r)),
      .i_b  (MID_W'(pp_hl_r)),
      .o_sum(mid)
  );

  always_ff @(posedge i_clk) begin
    mid_r <= mid;
    pp_ll_d_r <= pp_ll_r;
    pp_hh_d_r <= pp_hh_r;
    res_q_r <= shift_clamp(65'(res_prod_r), first_amount(i_res_shift_first));
  end

  // Stage 6: low and high halves, residual rounding
  pnp_csel_add #(
      .WIDTH(HI_W),
      .LOW_W(ADD_LOW_W)
  ) u_hi_add (
      .i_clk(i_clk),
      .i_a  (HI_W'(pp_hh_d_r)),
      .i_b  (HI_W'(mid_r >>> ADD_LOW_W)),
      .o_sum(hi)
  );

  always_ff @(posedge i_clk) begin
    lo_r <= 33'(pp_ll_d_r) + {1'b0, mid_r[15:0], 16'b0};
    hi_r <= hi;
    res_r[0] <= round_last(res_q_r, i_res_shift_last != '0);
  end

  // Stage 7: carry into the high half
  always_ff @(posedge i_clk) begin
    prod_r   <= {32'(hi_r + 33'(lo_r[32])), lo_r[31:0]};
    res_r[1] <= res_r[0];
  end

  // Stages 8 and 9: rounding shift and saturation
  always_ff @(posedge i_clk) begin
    q_r <= shift_clamp(65'(prod_r), i_shift_amount);
    res_r[2] <= res_r[1];
    y_r <= sat32((CLAMP_W + 1)'(round_last(q_r, i_shift_round)));
    res_r[3] <= i_res_en ? res_r[2] : '0;
  end

  // Stage 10: residual add
  pnp_csel_add #(
      .WIDTH(RES_ADD_W),
      .LOW_W(ADD_LOW_W),
      .REGISTERED(1'b1)
  ) u_res_add (
      .i_clk(i_clk),
      .i_a  (RES_ADD_W'(y_r)),
      .i_b  (RES_ADD_W'(res_r[3])),
      .o_sum(y_sum)
  );

  // Stage 11: saturate. Without a residual the term is zero, and a value already
  // in the int32 range passes unchanged.
  always_ff @(posedge i_clk) begin
    y_res_r <= sat32(y_sum);
  end

  // Stages 12 to 15: leaky slope product in 16x8 pieces and its rounding shift
  always_ff @(posedge i_clk) begin
    lc_lo_low_r <= y_res_r[15:0] * i_leaky_mult[7:0];
    lc_lo_high_r <= $signed({1'b0, y_res_r[15:0]}) * 25'($signed(i_leaky_mult[15:8]));
    lc_hi_low_r <= 25'($signed(y_res_r[31:16])) * $signed({1'b0, i_leaky_mult[7:0]});
    lc_hi_high_r <= 24'($signed(y_res_r[31:16])) * 24'($signed(i_leaky_mult[15:8]));
    y_keep_r[0] <= y_res_r;
    leaky_lo_r <= 33'(lc_lo_low_r) + (33'(lc_lo_high_r) <<< 8);
    leaky_hi_r <= 32'(lc_hi_low_r) + (32'(lc_hi_high_r) <<< 8);
    y_keep_r[1] <= y_keep_r[0];
    leaky_prod_r <= (49'(leaky_hi_r) <<< 16) + 49'(leaky_lo_r);
    y_keep_r[2] <= y_keep_r[1];
    leaky_q_r <= shift_clamp(65'(leaky_prod_r), first_amount(i_leaky_shift_first));
    y_keep_r[3] <= y_keep_r[2];
  end

  // Stage 16: activation
  assign relu  = y_keep_r[3][31] ? 32'sd0 : y_keep_r[3];
  assign leaky = sat32((CLAMP_W + 1)'(round_last(leaky_q_r, i_leaky_shift_last != '0)));

  always_ff @(posedge i_clk) begin
    case (i_act)
      ACT_RELU:  y_act_r <= relu;
      ACT_RELU6: y_act_r <= (relu > 32'(i_relu6_max)) ? 32'(i_relu6_max) : relu;
      ACT_LEAKY: y_act_r <= y_keep_r[3][31] ? leaky : y_keep_r[3];
      default:   y_act_r <= y_keep_r[3];
    endcase
  end

  // Stage 17: output zero point
  pnp_csel_add #(
      .WIDTH(OUT_W),
      .LOW_W(ADD_LOW_W),
      .REGISTERED(1'b1)
  ) u_out_add (
      .i_clk(i_clk),
      .i_a  (OUT_W'(y_act_r)),
      .i_b  (OUT_W'(i_zp_out)),
      .o_sum(out_sum)
  );

  always_ff @(posedge i_clk) begin
    keep_r <= i_keep;
  end

  // Stage 18: saturate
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

  // Stage 19: wait for the FP16 lanes, whose adders and multipliers take longer
  always_ff @(posedge i_clk) begin
    q_wait_r <= q_out_r;
  end

  assign o_q = q_wait_r;

endmodule
