// FP32 adder

module pnp_fp_add
  import pnp_fp_pkg::*;
#(
    parameter bit SPLIT_ROUND = 1'b0
) (
    input  logic        i_clk,
    input  logic        i_en,
    input  logic [31:0] i_a,
    input  logic [31:0] i_b,
    output logic [31:0] o_sum
);

  typedef enum logic [1:0] {
    KIND_FINITE,
    KIND_NAN,
    KIND_INF
  } kind_e;

  logic a_nan;
  logic b_nan;
  logic a_inf;
  logic b_inf;
  logic a_larger;
  logic [31:0] bigger;
  logic [30:0] smaller;
  logic [7:0] bigger_exp;
  logic [7:0] smaller_exp;
  logic subtract;
  logic exact_zero;
  kind_e kind;
  logic kind_sign;

  logic [23:0] s1_bigger_r;
  logic [23:0] s1_smaller_r;
  logic [4:0] s1_align_r;
  logic [7:0] s1_exp_r;
  logic s1_sign_r;
  logic s1_subtract_r;
  kind_e s1_kind_r;
  logic s1_kind_sign_r;

  logic [7:0] diff;
  logic [26:0] small_field;
  logic [26:0] small_shifted;
  logic small_sticky;
  logic [26:0] small_aligned;
  logic [27:0] addend;
  logic [28:0] sum;

  logic [27:0] s2_sum_r;
  logic signed [9:0] s2_exp_r;
  logic s2_sign_r;
  kind_e s2_kind_r;
  logic s2_kind_sign_r;

  // Classify the operands
  assign a_nan = fp32_is_nan(i_a);
  assign b_nan = fp32_is_nan(i_b);
  assign a_inf = fp32_is_inf(i_a);
  assign b_inf = fp32_is_inf(i_b);

  always_comb begin
    kind = KIND_FINITE;
    kind_sign = a_inf ? i_a[31] : i_b[31];
    if (a_nan || b_nan || (a_inf && b_inf && i_a[31] != i_b[31])) begin
      kind = KIND_NAN;
    end else if (a_inf || b_inf) begin
      kind = KIND_INF;
    end
  end

  // Order by magnitude, so the difference never goes negative
  assign a_larger = i_a[30:0] >= i_b[30:0];
  assign bigger = a_larger ? i_a : i_b;
  assign smaller = a_larger ? i_b[30:0] : i_a[30:0];
  assign bigger_exp = (bigger[30:23] == '0) ? 8'd1 : bigger[30:23];
  assign smaller_exp = (smaller[30:23] == '0) ? 8'd1 : smaller[30:23];
  assign subtract = i_a[31] != i_b[31];

  // Clamp the alignment a stage ahead of the shift
  assign diff = bigger_exp - smaller_exp;

  // An exact zero is +0 unless both operands are -0
  assign exact_zero = subtract && i_a[30:0] == i_b[30:0];

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      s1_bigger_r <= {bigger[30:23] != '0, bigger[22:0]};
      s1_smaller_r <= {smaller[30:23] != '0, smaller[22:0]};
      s1_align_r <= (diff > 8'd27) ? 5'd27 : 5'(diff);
      s1_exp_r <= bigger_exp;
      s1_sign_r <= exact_zero ? 1'b0 : bigger[31];
      s1_subtract_r <= subtract;
      s1_kind_r <= kind;
      s1_kind_sign_r <= kind_sign;
    end
  end

  // Align the smaller operand with three extra bits and a jammed sticky bit
  assign small_field = {s1_smaller_r, 3'd0};
  assign small_shifted = small_field >> s1_align_r;
  assign small_sticky = (small_field & ~(27'h7FFFFFF << s1_align_r)) != '0;
  assign small_aligned = {small_shifted[26:1], small_shifted[0] | small_sticky};

  // Add or subtract by carry select. A subtract adds the complement, with the
  // carry in placed below both operands.
  assign addend = s1_subtract_r ? ~{1'b0, small_aligned} : {1'b0, small_aligned};

  pnp_csel_add #(
      .WIDTH(29),
      .LOW_W(14)
  ) u_sum (
      .i_clk(i_clk),
      .i_a  ({1'b0, s1_bigger_r, 3'd0, s1_subtract_r}),
      .i_b  ({addend, s1_subtract_r}),
      .o_sum(sum)
  );

  // The carry-in position of the sum is not needed
  logic unused_sum;
  assign unused_sum = sum[0];

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      s2_sum_r <= sum[28:1];
      s2_exp_r <= 10'(s1_exp_r) - 10'sd153;
      s2_sign_r <= s1_sign_r;
      s2_kind_r <= s1_kind_r;
      s2_kind_sign_r <= s1_kind_sign_r;
    end
  end

  // Normalize and round, in one stage or in a stage each (FP_ADD_SPLIT_LAT)
  if (!SPLIT_ROUND) begin : g_one_stage
    logic [31:0] rounded;
    logic [31:0] s3_sum_r;

    pnp_fp_norm #(
        .W (28),
        .EW(10)
    ) u_norm (
        .i_sign(s2_sign_r),
        .i_mag (s2_sum_r),
        .i_exp (s2_exp_r),
        .o_fp32(rounded)
    );

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        case (s2_kind_r)
          KIND_NAN: s3_sum_r <= FP32_QNAN;
          KIND_INF: s3_sum_r <= {s2_kind_sign_r, 31'h7F800000};
          default:  s3_sum_r <= rounded;
        endcase
      end
    end

    assign o_sum = s3_sum_r;
  end else begin : g_two_stages
    fp32_unrounded_t s3_value_r;
    kind_e s3_kind_r;
    logic s3_kind_sign_r;
    logic [31:0] s4_sum_r;

    // Place the sum in the top bits of the normalize step's magnitude
    always_ff @(posedge i_clk) begin
      if (i_en) begin
        s3_value_r <= fp32_normalize(s2_sign_r, {s2_sum_r, 20'd0}, s2_exp_r - 10'sd20);
        s3_kind_r <= s2_kind_r;
        s3_kind_sign_r <= s2_kind_sign_r;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        case (s3_kind_r)
          KIND_NAN: s4_sum_r <= FP32_QNAN;
          KIND_INF: s4_sum_r <= {s3_kind_sign_r, 31'h7F800000};
          default:  s4_sum_r <= fp32_round(s3_value_r);
        endcase
      end
    end

    assign o_sum = s4_sum_r;
  end

`ifndef SYNTHESIS
  // Check the carry-select sum against the sum as written
  assert property (@(posedge i_clk) !$isunknown(
      {s1_bigger_r, small_aligned, s1_subtract_r}
  ) |-> sum[28:1] == (s1_subtract_r ? {1'b0, s1_bigger_r, 3'd0} -
                      {1'b0, small_aligned} : {1'b0, s1_bigger_r, 3'd0} + {1'b0, small_aligned}));
`endif

endmodule
