// Kernel transform FP16 lane

module pnp_ktx_lane
  import pnp_pkg::*;
  import pnp_ktx_pkg::*;
(
    input logic i_clk,
    input logic i_advance,
    input kernel16_t i_kernel,
    input term_coefs_t i_coef,
    input logic [1:0] i_sixths,
    input logic signed [3:0] i_scale,
    input logic i_divide,
    input logic i_zero,
    output opnd_t o_value
);

  localparam int unsigned EXP_W = 9;
  localparam int unsigned WIDE1_W = MAG_W + 27;
  localparam int unsigned WIDE2_W = MAG_W + 51;
  localparam int unsigned PRODUCT_W = QUOT_IN_W + 33;
  localparam int unsigned ROUND_LOW_W = 13;

  // Biased exponent of quotient bit 24 with no, one or two factors of c6, before the row
  // scales and the normalization shift
  localparam logic [7:0] EXP_BASE0 = 8'd147;
  localparam logic [7:0] EXP_BASE1 = 8'd145;
  localparam logic [7:0] EXP_BASE2 = 8'd142;

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [MAG_W-1:0] mag_t;

  typedef struct packed {
    logic nan;
    logic infinite;
    logic inf_neg;
    logic all_zero;
    logic zero_neg;
  } special_t;

  logic [TAPS-1:0][13:0] term_mant;
  logic [TAPS-1:0][SHIFT_W-3:0] term_shift;
  logic [TAPS-1:0] term_neg;
  special_t term_special;
  logic [TAPS-1:0][13:0] term_mant_r;
  logic [TAPS-1:0][SHIFT_W-3:0] term_shift_r;
  logic [TAPS-1:0] term_neg_r;
  special_t term_special_r;

  sum_t [TAPS:0] terms;
  sum_t sum;
  sum_t carry;
  sum_t sum_r;
  sum_t carry_r;
  sum_t total;
  sum_t negated_sum;
  sum_t negated_carry;
  sum_t negated;
  special_t sum_special_r;

  mag_t abs_r;
  logic abs_neg_r;
  special_t abs_special_r;

  logic [LZ_W-1:0] lead;
  mag_t norm_r;
  logic [LZ_W-1:0] lead_r;
  logic norm_zero_r;
  logic norm_neg_r;
  special_t norm_special_r;

  logic [3:0][WIDE1_W-1:0] wide1_terms;
  logic [WIDE1_W-1:0] wide1_sum;
  logic [WIDE1_W-1:0] wide1_carry;
  logic [WIDE1_W-1:0] wide1;
  logic [2:0][WIDE2_W-1:0] wide2_terms;
  logic [WIDE2_W-1:0] wide2_sum;
  logic [WIDE2_W-1:0] wide2_carry;
  logic [WIDE2_W-1:0] wide2;
  logic [QUOT_IN_W-1:0] top_nxt;
  logic sticky_nxt;
  logic [7:0] exp_base;
  logic [QUOT_IN_W-1:0] top_r;
  logic top_sticky_r;
  logic [EXP_W-1:0] top_exp_r;
  logic top_zero_r;
  logic top_neg_r;
  special_t top_special_r;

  logic [11:0][PRODUCT_W-1:0] product_terms;
  logic [PRODUCT_W-1:0] product_sum;
  logic [PRODUCT_W-1:0] product_carry;
  logic low_carry;
  logic [32:0] low_unused;
  logic [QUOT_W-1:0] quot_sum_r;
  logic [QUOT_W-1:0] quot_carry_r;
  logic quot_in_r;
  logic [QUOT_W:0] quot;
  logic quot_sticky_r;
  logic [EXP_W-1:0] quot_exp_r;
  logic quot_zero_r;
  logic quot_neg_r;
  special_t quot_special_r;

  logic [QUOT_W:0] quot_half_sum;
  logic [QUOT_W:0] quot_half_carry;
  logic [QUOT_W:0] high_up_sum;
  logic [QUOT_W:0] high_up_carry;
  logic [QUOT_W:0] high_up;
  logic [QUOT_W:0] low_up_sum;
  logic [QUOT_W:0] low_up_carry;
  logic [QUOT_W:0] low_up;
  logic high_round_up;
  logic low_round_up;
  logic high_overflow;
  logic low_overflow;
  logic [22:0] high_fraction;
  logic [22:0] low_fraction;
  logic [7:0] exp_plus1;
  logic [7:0] exp_plus2;
  logic [7:0] high_exponent;
  logic [7:0] low_exponent;
  opnd_t value_nxt;
  opnd_t value_r;

  // Stage 1, decode the taps
  // Fold the position's coefficient in and decide special values and zeros. The two low
  // shift bits are applied here to take two levels off the next stage.
  always_comb begin
    logic pos_inf;
    logic neg_inf;
    pos_inf = 1'b0;
    neg_inf = 1'b0;
    term_special = '{nan: 1'b0, infinite : 1'b0, inf_neg: 1'b0, all_zero: 1'b1, zero_neg: 1'b1};
    for (int t = 0; t < TAPS; t++) begin
      logic [4:0] e;
      logic [9:0] f;
      logic nan;
      logic infinite;
      logic zero;
      logic [SHIFT_W-1:0] shift;
      e = i_kernel[t][14:10];
      f = i_kernel[t][9:0];
      nan = (e == 5'h1F) && (f != '0);
      infinite = (e == 5'h1F) && (f == '0);
      zero = (e == 5'd0) && (f == '0);
      term_neg[t] = i_coef[t].negative ^ i_kernel[t][15];
      shift = SHIFT_W'((e == 5'd0) ? 5'd0 : e - 5'd1) + SHIFT_W'(i_coef[t].shift);
      term_mant[t] = (i_coef[t].nonzero && (e != 5'h1F)) ? 14'({e != 5'd0, f}) << shift[1:0] : '0;
      term_shift[t] = shift[SHIFT_W-1:2];
      if (i_coef[t].nonzero) begin
        term_special.nan = term_special.nan | nan;
        pos_inf = pos_inf | (infinite & !term_neg[t]);
        neg_inf = neg_inf | (infinite & term_neg[t]);
        term_special.all_zero = term_special.all_zero & zero;
        term_special.zero_neg = term_special.zero_neg & term_neg[t];
      end
    end
    term_special.nan = term_special.nan | (pos_inf & neg_inf);
    term_special.infinite = pos_inf | neg_inf;
    term_special.inf_neg = neg_inf;
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      term_mant_r <= term_mant;
      term_shift_r <= term_shift;
      term_neg_r <= term_neg;
      term_special_r <= term_special;
    end
  end

  // Stage 2, carry-save reduction
  // A negative term is inverted, and the ones that complete its negation enter as a tenth operand.
  always_comb begin
    logic [3:0] negatives;
    negatives = '0;
    for (int t = 0; t < TAPS; t++) begin
      sum_t part;
      part = sum_t'(term_mant_r[t]) << {term_shift_r[t], 2'b00};
      terms[t] = term_neg_r[t] ? ~part : part;
      negatives = negatives + 4'(term_neg_r[t]);
    end
    terms[TAPS] = sum_t'(negatives);
  end

  pnp_csa #(
      .WIDTH(SUM_W),
      .COUNT(TAPS + 1)
  ) u_terms (
      .i_operands(terms),
      .o_sum     (sum),
      .o_carry   (carry)
  );

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      sum_r <= sum;
      carry_r <= carry;
      sum_special_r <= term_special_r;
    end
  end

  // Stage 3, resolve the magnitude
  // The sum and its negation resolve side by side. The negation is ~sum + ~carry + 2, the
  // two ones entering as a carry-save constant and a carry in.
  pnp_ktx_add #(
      .WIDTH(SUM_W)
  ) u_total (
      .i_a    (sum_r),
      .i_b    (carry_r),
      .i_carry(1'b0),
      .o_sum  (total)
  );

  assign negated_sum   = ~sum_r ^ ~carry_r ^ sum_t'(1);
  assign negated_carry = ((~sum_r & ~carry_r) | ((~sum_r | ~carry_r) & sum_t'(1))) << 1;

  pnp_ktx_add #(
      .WIDTH(SUM_W)
  ) u_negated (
      .i_a    (negated_sum),
      .i_b    (negated_carry),
      .i_carry(1'b1),
      .o_sum  (negated)
  );

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      abs_r <= mag_t'(total[SUM_W-1] ? negated : total);
      abs_neg_r <= total[SUM_W-1];
      abs_special_r <= sum_special_r;
    end
  end

  // Stage 4, normalize
  always_comb begin
    lead = LZ_W'(MAG_W);
    for (int b = 0; b < MAG_W; b++) begin
      if (abs_r[b]) lead = LZ_W'(MAG_W - 1 - b);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      norm_r <= abs_r << lead;
      lead_r <= lead;
      norm_zero_r <= (abs_r == '0);
      norm_neg_r <= abs_neg_r;
      norm_special_r <= abs_special_r;
    end
  end

  // Stage 5: top bits of the magnitude times 9 * c6^n, and the sticky bit below them.
  // c6 is 0xAAAAAB * 2^-26 and 3 * 0xAAAAAB = 2^25 + 1, so 9 * c6^n needs only shifts and
  // adds, and the next stage divides the top bits by 9, which is exact because
  // floor(floor(Y / 2^c) / 9) = floor(Y / (9 * 2^c)). 0xAAAAAB is odd, so the bits of the
  // product below the top are zero exactly when those of the magnitude are.
  always_comb begin
    wide1_terms[0] = WIDE1_W'(norm_r) << 26;
    wide1_terms[1] = WIDE1_W'(norm_r) << 25;
    wide1_terms[2] = WIDE1_W'(norm_r) << 1;
    wide1_terms[3] = WIDE1_W'(norm_r);
    wide2_terms[0] = WIDE2_W'(norm_r) << 50;
    wide2_terms[1] = WIDE2_W'(norm_r) << 26;
    wide2_terms[2] = WIDE2_W'(norm_r);
  end

  pnp_csa #(
      .WIDTH(WIDE1_W),
      .COUNT(4)
  ) u_wide1_terms (
      .i_operands(wide1_terms),
      .o_sum     (wide1_sum),
      .o_carry   (wide1_carry)
  );

  pnp_ktx_add #(
      .WIDTH(WIDE1_W)
  ) u_wide1 (
      .i_a    (wide1_sum),
      .i_b    (wide1_carry),
      .i_carry(1'b0),
      .o_sum  (wide1)
  );

  pnp_csa #(
      .WIDTH(WIDE2_W),
      .COUNT(3)
  ) u_wide2_terms (
      .i_operands(wide2_terms),
      .o_sum     (wide2_sum),
      .o_carry   (wide2_carry)
  );

  pnp_ktx_add #(
      .WIDTH(WIDE2_W)
  ) u_wide2 (
      .i_a    (wide2_sum),
      .i_b    (wide2_carry),
      .i_carry(1'b0),
      .o_sum  (wide2)
  );

  always_comb begin
    case (i_sixths)
      2'd0: begin
        top_nxt = QUOT_IN_W'(norm_r[MAG_W-1-:QUOT_W]);
        sticky_nxt = (norm_r[MAG_W-1-QUOT_W:0] != '0);
        exp_base = EXP_BASE0;
      end
      2'd1: begin
        top_nxt = QUOT_IN_W'(wide1[WIDE1_W-1:MAG_W-2]);
        sticky_nxt = (norm_r[MAG_W-3:0] != '0);
        exp_base = EXP_BASE1;
      end
      default: begin
        top_nxt = wide2[WIDE2_W-1-:QUOT_IN_W];
        sticky_nxt = 1'b1;
        exp_base = EXP_BASE2;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      top_r <= top_nxt;
      top_sticky_r <= sticky_nxt;
      top_exp_r <= EXP_W'(exp_base) + EXP_W'(i_scale) - EXP_W'(lead_r);
      top_zero_r <= norm_zero_r;
      top_neg_r <= norm_neg_r;
      top_special_r <= norm_special_r;
    end
  end

  // Stage 6: exact floor division by 9 as a product with ceil(2^33 / 9). The eleven
  // terms are reduced to two, and only the carry out of the bits below the quotient is
  // resolved here; the last add of the quotient bits is left to the next stage.
  always_comb begin
    for (int n = 0; n < 11; n++) begin
      logic [PRODUCT_W-1:0] shifted;
      shifted = PRODUCT_W'(top_r) << (33 - 3 * (n + 1));
      product_terms[n] = n[0] ? ~shifted : shifted;
    end
    product_terms[11] = PRODUCT_W'(5);
  end

  pnp_csa #(
      .WIDTH(PRODUCT_W),
      .COUNT(12)
  ) u_product (
      .i_operands(product_terms),
      .o_sum     (product_sum),
      .o_carry   (product_carry)
  );

  pnp_ktx_add #(
      .WIDTH(34)
  ) u_low (
      .i_a    ({1'b0, product_sum[32:0]}),
      .i_b    ({1'b0, product_carry[32:0]}),
      .i_carry(1'b0),
      .o_sum  ({low_carry, low_unused})
  );

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      quot_sum_r <= i_divide ? product_sum[33+:QUOT_W] : top_r[QUOT_W-1:0];
      quot_carry_r <= i_divide ? product_carry[33+:QUOT_W] : '0;
      quot_in_r <= i_divide && low_carry;
      quot_sticky_r <= top_sticky_r;
      quot_exp_r <= top_exp_r;
      quot_zero_r <= top_zero_r;
      quot_neg_r <= top_neg_r;
      quot_special_r <= top_special_r;
    end
  end

  // Stage 7, round to nearest even and pack
  // The quotient resolves beside its sums plus one unit at either mantissa position (4 with
  // the top bit set, else 2), so rounding selects a sum instead of adding after the
  // quotient's carry chain. The sums keep a carry bit, because the registered pair may
  // overflow the quotient width.

  // Fold the carry in and the rounding units into carry-save pairs
  assign quot_half_sum = {1'b0, quot_sum_r ^ quot_carry_r};
  assign quot_half_carry = {quot_sum_r & quot_carry_r, quot_in_r};
  assign high_up_sum = {1'b0, quot_sum_r ^ quot_carry_r ^ QUOT_W'(4)};
  assign high_up_carry = {
    (quot_sum_r & quot_carry_r) | ((quot_sum_r | quot_carry_r) & QUOT_W'(4)), quot_in_r
  };
  assign low_up_sum = {1'b0, quot_sum_r ^ quot_carry_r ^ QUOT_W'(2)};
  assign low_up_carry = {
    (quot_sum_r & quot_carry_r) | ((quot_sum_r | quot_carry_r) & QUOT_W'(2)), quot_in_r
  };

  pnp_csel_add #(
      .WIDTH(QUOT_W + 1),
      .LOW_W(ROUND_LOW_W)
  ) u_quot (
      .i_clk(i_clk),
      .i_a  (quot_half_sum),
      .i_b  (quot_half_carry),
      .o_sum(quot)
  );

  pnp_csel_add #(
      .WIDTH(QUOT_W + 1),
      .LOW_W(ROUND_LOW_W)
  ) u_high_up (
      .i_clk(i_clk),
      .i_a  (high_up_sum),
      .i_b  (high_up_carry),
      .o_sum(high_up)
  );

  pnp_csel_add #(
      .WIDTH(QUOT_W + 1),
      .LOW_W(ROUND_LOW_W)
  ) u_low_up (
      .i_clk(i_clk),
      .i_a  (low_up_sum),
      .i_b  (low_up_carry),
      .o_sum(low_up)
  );

  // Decide the rounding for both alignments
  // A carry out of the mantissa leaves a zero fraction in the incremented sum, and the
  // exponent takes one more. With the top bit set, that carry is the change of bit QUOT_W.
  assign high_round_up = quot[1] && (quot[0] || quot_sticky_r || quot[2]);
  assign low_round_up = quot[0] && (quot_sticky_r || quot[1]);
  assign high_overflow = high_round_up && (high_up[QUOT_W] ^ quot[QUOT_W]);
  assign low_overflow = low_round_up && low_up[QUOT_W-1];
  assign high_fraction = high_round_up ? high_up[QUOT_W-2-:23] : quot[QUOT_W-2-:23];
  assign low_fraction = low_round_up ? low_up[QUOT_W-3-:23] : quot[QUOT_W-3-:23];

  assign exp_plus1 = quot_exp_r[7:0] + 8'd1;
  assign exp_plus2 = quot_exp_r[7:0] + 8'd2;
  assign high_exponent = high_overflow ? exp_plus2 : exp_plus1;
  assign low_exponent = low_overflow ? exp_plus1 : quot_exp_r[7:0];

  // Select by the top bit and pack
  always_comb begin
    if (quot[QUOT_W-1]) begin
      value_nxt = {quot_neg_r, high_exponent, high_fraction};
    end else begin
      value_nxt = {quot_neg_r, low_exponent, low_fraction};
    end
    if (i_zero) begin
      value_nxt = '0;
    end else if (quot_special_r.nan) begin
      value_nxt = 32'h7FC0_0000;
    end else if (quot_special_r.infinite) begin
      value_nxt = {quot_special_r.inf_neg, 31'h7F80_0000};
    end else if (quot_special_r.all_zero) begin
      value_nxt = {quot_special_r.zero_neg, 31'd0};
    end else if (quot_zero_r) begin
      value_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      value_r <= value_nxt;
    end
  end

  assign o_value = value_r;

  // Bits below the quotient and the rounding, and the exponent's guard bit, are not needed
  logic unused_bits;
  assign unused_bits = ^{wide1[MAG_W-3:0], wide2[WIDE2_W-QUOT_IN_W-1:0], product_sum[PRODUCT_W-1:59],
                         product_carry[PRODUCT_W-1:59], low_unused, quot_exp_r[EXP_W-1],
                         high_up[QUOT_W-1], high_up[1:0], low_up[QUOT_W], low_up[QUOT_W-2], low_up[0]};

`ifndef SYNTHESIS
  // Round and pack in series, as two adds after the quotient
  function automatic opnd_t value_expected(
      input logic [QUOT_W-1:0] quot_sum, input logic [QUOT_W-1:0] quot_carry, input logic quot_in,
      input logic quot_sticky, input logic [EXP_W-1:0] quot_exp, input logic quot_zero,
      input logic quot_neg, input special_t quot_special, input logic zero);
    logic [QUOT_W-1:0] quotient;
    logic [23:0] mant;
    logic round_bit;
    logic sticky;
    // verilator lint_off UNUSEDSIGNAL
    // The packing drops the hidden bit and the exponent's guard bit
    logic [24:0] rounded;
    logic [EXP_W-1:0] exponent;
    // verilator lint_on UNUSEDSIGNAL
    quotient = quot_sum + quot_carry + QUOT_W'(quot_in);
    if (quotient[QUOT_W-1]) begin
      mant = quotient[QUOT_W-1-:24];
      round_bit = quotient[1];
      sticky = quotient[0] | quot_sticky;
    end else begin
      mant = quotient[QUOT_W-2-:24];
      round_bit = quotient[0];
      sticky = quot_sticky;
    end
    rounded  = {1'b0, mant} + 25'(round_bit && (sticky || mant[0]));
    exponent = quot_exp + EXP_W'(quotient[QUOT_W-1]) + EXP_W'(rounded[24]);
    if (zero) return '0;
    if (quot_special.nan) return 32'h7FC0_0000;
    if (quot_special.infinite) return {quot_special.inf_neg, 31'h7F80_0000};
    if (quot_special.all_zero) return {quot_special.zero_neg, 31'd0};
    if (quot_zero) return '0;
    return {quot_neg, exponent[7:0], rounded[24] ? 23'd0 : rounded[22:0]};
  endfunction

  a_value_rounding :
  assert property (@(posedge i_clk) !$isunknown(
      {
        quot_sum_r,
        quot_carry_r,
        quot_in_r,
        quot_sticky_r,
        quot_exp_r,
        quot_zero_r,
        quot_neg_r,
        quot_special_r,
        i_zero
      }
  ) |-> value_nxt == value_expected(
      quot_sum_r,
      quot_carry_r,
      quot_in_r,
      quot_sticky_r,
      quot_exp_r,
      quot_zero_r,
      quot_neg_r,
      quot_special_r,
      i_zero
  ))
  else $error("pnp_ktx_lane: rounded value differs from the rounding in series");
`endif

endmodule
