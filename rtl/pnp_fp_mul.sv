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

  localparam int unsigned W = 48;
  localparam int unsigned LZW = $clog2(W + 1);
  localparam int unsigned TREE = 1 << LZW;
  localparam int unsigned IW = 13;
  localparam int unsigned FW = W + 24;
  localparam int unsigned SW = $clog2(FW + 1) + 1;

  typedef enum logic [1:0] {
    KIND_FINITE,
    KIND_NAN,
    KIND_INF,
    KIND_ZERO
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

  logic [W-1:0] s2_product_r;
  logic signed [9:0] s2_exp_r;
  logic s2_sign_r;
  kind_e s2_kind_r;

  logic [TREE-1:0] padded;
  logic [TREE-1:0][LZW-1:0] counts;
  logic [TREE-1:0] empty;
  logic [LZW-1:0] zeros;
  logic signed [IW-1:0] exp_wide;
  logic signed [IW-1:0] subnormal_cut;
  logic [W-1:0] subnormal_bits;
  logic [W-1:0] overflow_bits;
  logic [W-1:0] below;
  logic subnormal;
  logic [W+25:0] normal_field;
  logic [22:0] fraction;
  logic guard;
  logic sticky;
  kind_e finite_kind;

  // Only part of each is read
  // verilator lint_off UNUSEDSIGNAL
  logic signed [IW-1:0] biased;
  logic signed [IW-1:0] shift_subnormal;
  logic [FW-1:0] subnormal_field;
  // verilator lint_on UNUSEDSIGNAL

  logic [30:0] s3_truncated_r;
  logic s3_guard_r;
  logic s3_sticky_r;
  logic s3_sign_r;
  kind_e s3_kind_r;

  logic round_up;
  logic [30:0] ones_below;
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

  // Count leading zeros in a tree. A one below the product caps the count at W.
  assign padded = {s2_product_r, 1'b1, {(TREE - W - 1) {1'b0}}};

  always_comb begin
    for (int bit_index = 0; bit_index < TREE; bit_index++) begin
      empty[bit_index]  = !padded[bit_index];
      counts[bit_index] = '0;
    end
    for (int level = 0; level < LZW; level++) begin
      for (int group = 0; group < (TREE >> (level + 1)); group++) begin
        logic high_empty;
        logic [LZW-1:0] high_count;
        logic [LZW-1:0] low_count;
        high_empty = empty[(2*group+1)<<level];
        high_count = counts[(2*group+1)<<level];
        low_count = counts[(2*group)<<level];
        empty[(2*group)<<level] = high_empty && empty[(2*group)<<level];
        counts[(2*group)<<level] = high_empty ? (low_count | (LZW'(1) << level)) : high_count;
      end
    end
    zeros = counts[0];
  end

  // Classify by comparing the exponent with constants, apart from the count
  assign exp_wide = IW'(s2_exp_r);
  assign subnormal_cut = -IW'(126) - exp_wide;

  always_comb begin
    for (int bit_index = 0; bit_index < W; bit_index++) begin
      subnormal_bits[bit_index] = s2_product_r[bit_index] && exp_wide >= IW'(-126 - bit_index);
      overflow_bits[bit_index] = s2_product_r[bit_index] && exp_wide >= IW'(128 - bit_index);
      below[bit_index] = s2_product_r[bit_index] && exp_wide <= IW'(-151 - bit_index);
    end
  end
  assign subnormal = subnormal_bits == '0;

  // Shift a normal result's leading one to the top, a subnormal one right to the
  // fixed exponent
  assign normal_field = {s2_product_r, 26'd0} << zeros;
  assign shift_subnormal = (subnormal_cut > IW'(FW)) ? IW'(FW) : subnormal_cut;
  assign subnormal_field = {s2_product_r, 24'd0} >> shift_subnormal[SW-1:0];
  assign biased = exp_wide + IW'(W + 126) - IW'(zeros);

  assign fraction = subnormal ? subnormal_field[23:1] : normal_field[W+24-:23];
  assign guard = subnormal ? subnormal_field[0] : normal_field[W+1];
  assign sticky = subnormal ? below != '0 : normal_field[W:0] != '0;

  always_comb begin
    finite_kind = KIND_FINITE;
    if (s2_product_r == '0) begin
      finite_kind = KIND_ZERO;
    end else if (overflow_bits != '0) begin
      finite_kind = KIND_INF;
    end
  end

  // Stage 3: normalize
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      s3_truncated_r <= {subnormal ? 8'd0 : biased[7:0], fraction};
      s3_guard_r <= guard;
      s3_sticky_r <= sticky;
      s3_sign_r <= s2_sign_r;
      s3_kind_r <= (s2_kind_r == KIND_FINITE) ? finite_kind : s2_kind_r;
    end
  end

  // Round to nearest even through a prefix-tree increment, because a plain
  // increment is built as a ripple chain. A carry out of the fraction raises
  // the exponent, up to infinity.
  assign round_up = s3_guard_r && (s3_sticky_r || s3_truncated_r[0]);

  always_comb begin
    ones_below = {s3_truncated_r[29:0], 1'b1};
    for (int distance = 1; distance < 31; distance *= 2) begin
      for (int bit_index = 30; bit_index >= distance; bit_index--) begin
        ones_below[bit_index] = ones_below[bit_index] && ones_below[bit_index-distance];
      end
    end
  end

  // Stage 4: round
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      case (s3_kind_r)
        KIND_NAN:  s4_prod_r <= FP32_QNAN;
        KIND_INF:  s4_prod_r <= {s3_sign_r, 31'h7F800000};
        KIND_ZERO: s4_prod_r <= {s3_sign_r, 31'd0};
        default:   s4_prod_r <= {s3_sign_r, s3_truncated_r ^ (ones_below & {31{round_up}})};
      endcase
    end
  end

  assign o_prod = s4_prod_r;

endmodule
