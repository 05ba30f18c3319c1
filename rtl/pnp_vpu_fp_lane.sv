// FP16 post-processing lane of one channel

module pnp_vpu_fp_lane
  import pnp_pkg::*;
  import pnp_fp_pkg::*;
(
    input  logic        i_clk,
    input  logic [31:0] i_y,
    input  logic [31:0] i_bias,
    input  logic [15:0] i_res,
    input  logic [31:0] i_res_scale,
    input  logic [31:0] i_scale,
    input  logic        i_res_en,
    input  logic [31:0] i_leaky,
    input  act_e        i_act,
    input  logic        i_keep,
    output logic [15:0] o_q
);

  localparam logic [31:0] FP32_SIX = 32'h40C00000;
  localparam logic [31:0] FP32_NEG_ZERO = 32'h80000000;

  logic [31:0] y_r;
  logic [31:0] bias_r;
  logic [31:0] res_r;
  logic [31:0] biased;
  logic [31:0] res_product;
  logic [31:0] res_product_r[FP_ADD_SPLIT_LAT];
  logic [31:0] scaled;
  logic [31:0] res_term;
  logic [31:0] summed;
  logic [31:0] summed_r[FP_MUL_LAT];
  logic [31:0] leaky;
  logic [31:0] t;
  logic t_nan;
  logic t_above_zero;
  logic t_below_zero;
  logic [31:0] relu;
  logic [31:0] act_r;
  logic [15:0] q_r;

  // Stage 1: operands, residual widened. The residual scale, the scale and the
  // leaky slope enter their multipliers a stage ahead of the values, which unpack
  // and register them, so neither a context choice nor their decoding comes
  // ahead of the partial products.
  always_ff @(posedge i_clk) begin
    y_r <= i_y;
    bias_r <= i_bias;
    res_r <= fp16_to_fp32(i_res);
  end

  // Stages 2 to 5: bias, residual scale
  pnp_fp_add #(
      .SPLIT_ROUND(1'b1)
  ) u_bias (
      .i_clk(i_clk),
      .i_en (1'b1),
      .i_a  (y_r),
      .i_b  (bias_r),
      .o_sum(biased)
  );

  pnp_fp_mul #(
      .B_AHEAD(1'b1)
  ) u_res_scale (
      .i_clk (i_clk),
      .i_en  (1'b1),
      .i_a   (res_r),
      .i_b   (i_res_scale),
      .o_prod(res_product)
  );

  // Stages 6 to 9: scale, residual product waits
  pnp_fp_mul #(
      .B_AHEAD(1'b1)
  ) u_scale (
      .i_clk (i_clk),
      .i_en  (1'b1),
      .i_a   (biased),
      .i_b   (i_scale),
      .o_prod(scaled)
  );

  always_ff @(posedge i_clk) begin
    res_product_r[0] <= res_product;
    for (int k = 1; k < FP_ADD_SPLIT_LAT; k++) begin
      res_product_r[k] <= res_product_r[k-1];
    end
  end

  // Stages 10 to 13: residual add. Without a residual the term is -0, which
  // leaves every value, +0 and -0 included, as it is.
  assign res_term = i_res_en ? res_product_r[FP_ADD_SPLIT_LAT-1] : FP32_NEG_ZERO;

  pnp_fp_add #(
      .SPLIT_ROUND(1'b1)
  ) u_res_add (
      .i_clk(i_clk),
      .i_en (1'b1),
      .i_a  (scaled),
      .i_b  (res_term),
      .o_sum(summed)
  );

  // Stages 14 to 17: leaky slope, value waits
  pnp_fp_mul #(
      .B_AHEAD(1'b1)
  ) u_leaky (
      .i_clk (i_clk),
      .i_en  (1'b1),
      .i_a   (summed),
      .i_b   (i_leaky),
      .o_prod(leaky)
  );

  always_ff @(posedge i_clk) begin
    summed_r[0] <= summed;
    for (int k = 1; k < FP_MUL_LAT; k++) begin
      summed_r[k] <= summed_r[k-1];
    end
  end

  // Stage 18: activation, which passes NaN
  assign t = summed_r[FP_MUL_LAT-1];
  assign t_nan = fp32_is_nan(t);
  assign t_above_zero = !t[31] && t[30:0] != '0 && !t_nan;
  assign t_below_zero = t[31] && t[30:0] != '0 && !t_nan;
  assign relu = (t_above_zero || t_nan) ? t : '0;

  always_ff @(posedge i_clk) begin
    case (i_act)
      ACT_RELU:  act_r <= relu;
      ACT_RELU6: act_r <= (!t_nan && t_above_zero && t[30:0] > FP32_SIX[30:0]) ? FP32_SIX : relu;
      ACT_LEAKY: act_r <= t_below_zero ? leaky : t;
      default:   act_r <= t;
    endcase
  end

  // Stage 19: round to FP16, unused lanes written as zero
  always_ff @(posedge i_clk) begin
    q_r <= i_keep ? fp32_to_fp16(act_r) : '0;
  end

  assign o_q = q_r;

endmodule
