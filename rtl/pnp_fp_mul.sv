// FP32 multiplier

module pnp_fp_mul
  import pnp_fp_pkg::*;
#(
    // Take the second operand one enabled cycle ahead of the first, and hold it
    // unpacked in registers of its own
    parameter bit B_AHEAD = 1'b0
) (
    input  logic        i_clk,
    input  logic        i_en,
    input  logic [31:0] i_a,
    input  logic [31:0] i_b,
    output logic [31:0] o_prod
);

  localparam int unsigned JOIN_LOW_W = 24;

  typedef enum logic [1:0] {
    KIND_FINITE,
    KIND_NAN,
    KIND_INF
  } kind_e;

  // Operand with its hidden bit, the exponent of its scale and its class
  typedef struct packed {
    logic sign;
    logic zero;
    logic infinity;
    logic nan;
    logic [7:0] exp;
    logic [23:0] significand;
  } operand_t;

  operand_t a_op;
  operand_t b_op;
  kind_e kind;

  logic [3:0][29:0] s1_part_r;
  logic signed [9:0] s1_exp_r;
  logic s1_sign_r;
  kind_e s1_kind_r;

  logic [3:0][47:0] join_term;
  logic [47:0] first_sum;
  logic [47:0] first_carry;
  logic [47:0] join_sum;
  logic [47:0] join_carry;
  logic [47:0] join_product;

  logic [47:0] s2_product_r;
  logic signed [9:0] s2_exp_r;
  logic s2_sign_r;
  kind_e s2_kind_r;

  fp32_unrounded_t s3_value_r;
  kind_e s3_kind_r;
  logic [31:0] s4_prod_r;

  // Split an operand into its fields
  function automatic operand_t unpack(input logic [31:0] value);
    operand_t result;
    result.sign = value[31];
    result.zero = value[30:0] == '0;
    result.infinity = fp32_is_inf(value);
    result.nan = fp32_is_nan(value);
    result.exp = (value[30:23] == '0) ? 8'd1 : value[30:23];
    result.significand = {value[30:23] != '0, value[22:0]};
    return result;
  endfunction

  // Choose 0, b, 2b or 3b by a pair of bits of the first operand
  function automatic logic [29:0] multiple(input logic [1:0] digit, input logic [23:0] single,
                                           input logic [25:0] triple);
    logic [29:0] result;
    case (digit)
      2'd0: result = '0;
      2'd1: result = 30'(single);
      2'd2: result = 30'(single) << 1;
      default: result = 30'(triple);
    endcase
    return result;
  endfunction

  // Unpack the operands
  assign a_op = unpack(i_a);

  // Classify the product
  always_comb begin
    kind = KIND_FINITE;
    if (a_op.nan || b_op.nan || (a_op.infinity && b_op.zero) || (b_op.infinity && a_op.zero)) begin
      kind = KIND_NAN;
    end else if (a_op.infinity || b_op.infinity) begin
      kind = KIND_INF;
    end
  end

  // Stage 1: four partial products, each 6 by 24 bits, whose sum the next stage
  // forms. Quarters rather than halves keep them short enough for the stage,
  // because the first operand comes straight from another unit's output register.
  if (B_AHEAD) begin : g_b_ahead
    operand_t b_next;

    // Keep each instance's copy apart from equal ones in other instances, because
    // one register shared by several multipliers would drive all their partial
    // products. Unlike dont_touch, keep still lets the copy be sized and buffered.
    (* keep = "true" *) operand_t b_op_r;
    (* keep = "true" *) logic [25:0] b_triple_r;

    assign b_next = unpack(i_b);

    // Unpack the held operand and form three times its significand, a cycle
    // before the product, so that each pair of the first operand's bits only
    // chooses one of 0, b, 2b and 3b and no recoding sits on the product stage
    always_ff @(posedge i_clk) begin
      if (i_en) begin
        b_op_r <= b_next;
        b_triple_r <= 26'(b_next.significand) * 26'd3;
      end
    end

    assign b_op = b_op_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        for (int q = 0; q < 4; q++) begin
          s1_part_r[q] <= multiple(a_op.significand[6*q+:2], b_op.significand, b_triple_r) +
              (multiple(a_op.significand[6*q+2+:2], b_op.significand, b_triple_r) << 2) +
              (multiple(a_op.significand[6*q+4+:2], b_op.significand, b_triple_r) << 4);
        end
      end
    end
  end else begin : g_b_now
    assign b_op = unpack(i_b);

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        for (int q = 0; q < 4; q++) begin
          s1_part_r[q] <= a_op.significand * b_op.significand[6*q+:6];
        end
      end
    end
  end

  // Add the exponents
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      s1_exp_r  <= 10'(a_op.exp) + 10'(b_op.exp) - 10'sd300;
      s1_sign_r <= a_op.sign ^ b_op.sign;
      s1_kind_r <= kind;
    end
  end

  // Place the quarters at their weights
  always_comb begin
    for (int q = 0; q < 4; q++) begin
      join_term[q] = 48'(s1_part_r[q]) << (6 * q);
    end
  end

  // Reduce them to a sum and a carry word. The product fits 48 bits, so the
  // carries out of the top bit are dropped.
  assign first_sum = join_term[0] ^ join_term[1] ^ join_term[2];
  assign first_carry = ((join_term[0] & join_term[1]) | (join_term[0] & join_term[2]) |
                        (join_term[1] & join_term[2])) << 1;
  assign join_sum = first_sum ^ first_carry ^ join_term[3];
  assign join_carry = ((first_sum & first_carry) | (first_sum & join_term[3]) |
                       (first_carry & join_term[3])) << 1;

  // Join the quarters by carry select
  pnp_csel_add #(
      .WIDTH(48),
      .LOW_W(JOIN_LOW_W)
  ) u_join_add (
      .i_clk(i_clk),
      .i_a  (join_sum),
      .i_b  (join_carry),
      .o_sum(join_product)
  );

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      s2_product_r <= join_product;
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
