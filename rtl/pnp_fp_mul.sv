// FP32 multiplier

module pnp_fp_mul
  import pnp_fp_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_en,
    input  logic [31:0] i_a,
    input  logic [31:0] i_b,
    output logic [31:0] o_prod
);

  typedef enum logic [1:0] {
    KIND_FINITE,
    KIND_NAN,
    KIND_INF
  } kind_e;

  logic a_zero;
  logic b_zero;
  logic a_inf;
  logic b_inf;
  kind_e kind;
  logic [23:0] a_significand;
  logic [23:0] b_significand;
  logic [7:0] a_exp;
  logic [7:0] b_exp;

  logic [3:0][29:0] s1_part_r;
  logic signed [9:0] s1_exp_r;
  logic s1_sign_r;
  kind_e s1_kind_r;

  logic [47:0] s2_product_r;
  logic signed [9:0] s2_exp_r;
  logic s2_sign_r;
  kind_e s2_kind_r;

  fp32_unrounded_t s3_value_r;
  kind_e s3_kind_r;
  logic [31:0] s4_prod_r;

  // Classify the operands
  assign a_zero = i_a[30:0] == '0;
  assign b_zero = i_b[30:0] == '0;
  assign a_inf  = fp32_is_inf(i_a);
  assign b_inf  = fp32_is_inf(i_b);

  always_comb begin
    kind = KIND_FINITE;
    if (fp32_is_nan(i_a) || fp32_is_nan(i_b) || (a_inf && b_zero) || (b_inf && a_zero)) begin
      kind = KIND_NAN;
    end else if (a_inf || b_inf) begin
      kind = KIND_INF;
    end
  end

  // Multiply by each quarter of the second significand, and add the exponents.
  // Quarters rather than halves keep the partial products short enough for the
  // stage, because the operand comes straight from another unit's output register.
  assign a_significand = {i_a[30:23] != '0, i_a[22:0]};
  assign b_significand = {i_b[30:23] != '0, i_b[22:0]};
  assign a_exp = (i_a[30:23] == '0) ? 8'd1 : i_a[30:23];
  assign b_exp = (i_b[30:23] == '0) ? 8'd1 : i_b[30:23];

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int q = 0; q < 4; q++) begin
        s1_part_r[q] <= a_significand * b_significand[6*q+:6];
      end
      s1_exp_r  <= 10'(a_exp) + 10'(b_exp) - 10'sd300;
      s1_sign_r <= i_a[31] ^ i_b[31];
      s1_kind_r <= kind;
    end
  end

  // Join the quarters
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      s2_product_r <= (48'(s1_part_r[3]) << 18) + (48'(s1_part_r[2]) << 12)
          + (48'(s1_part_r[1]) << 6) + 48'(s1_part_r[0]);
      s2_exp_r <= s1_exp_r;
      s2_sign_r <= s1_sign_r;
      s2_kind_r <= s1_kind_r;
    end
  end

  // Stage 3: normalize
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      s3_value_r <= fp32_normalize(s2_sign_r, s2_product_r, s2_exp_r);
      s3_kind_r  <= s2_kind_r;
    end
  end

  // Stage 4: round
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      case (s3_kind_r)
        KIND_NAN: s4_prod_r <= FP32_QNAN;
        KIND_INF: s4_prod_r <= {s3_value_r.sign, 31'h7F800000};
        default:  s4_prod_r <= fp32_round(s3_value_r);
      endcase
    end
  end

  assign o_prod = s4_prod_r;

endmodule
