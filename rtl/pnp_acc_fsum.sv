// Output transform FP32 sum

module pnp_acc_fsum
  import pnp_fp_pkg::*;
  import pnp_acc_pkg::*;
(
    input  logic                          i_clk,
    input  logic [      3:0]              i_en,
    input  logic [TERMS-1:0][       31:0] i_term,
    input  logic [TERMS-1:0]              i_valid,
    input  logic [TERMS-1:0]              i_neg,
    input  logic [TERMS-1:0][SHIFT_W-1:0] i_shift,
    output logic [     31:0]              o_sum
);

  // Sum window with guard bits
  localparam int unsigned P = 24;
  localparam int unsigned G = 3;
  localparam int unsigned QE_W = 9;
  localparam int unsigned AL_W = P + G + 1;
  localparam int unsigned SUM_W = AL_W + 1 + $clog2(TERMS);
  localparam int unsigned EXP_W = 10;

  typedef struct packed {
    logic nan;
    logic pos_inf;
    logic neg_inf;
    logic finite;
    logic neg_zero;
  } flags_t;

  logic [TERMS-1:0][P-1:0] mant;
  logic [TERMS-1:0][QE_W-1:0] qexp;
  logic [TERMS-1:0] sign;
  logic [QE_W-1:0] qmax;
  flags_t flags;

  logic [TERMS-1:0][P-1:0] s1_mant_r;
  logic [TERMS-1:0][QE_W-1:0] s1_qexp_r;
  logic [TERMS-1:0] s1_sign_r;
  logic [QE_W-1:0] s1_qmax_r;
  flags_t s1_flags_r;

  logic [TERMS-1:0][AL_W:0] aligned;
  logic [TERMS-1:0][AL_W:0] s2_aligned_r;
  logic [QE_W-1:0] s2_qmax_r;
  flags_t s2_flags_r;

  logic [TERMS:0][SUM_W-1:0] operands;
  logic [SUM_W-1:0] tree_sum;
  logic [SUM_W-1:0] tree_carry;
  logic signed [SUM_W-1:0] total;
  logic signed [SUM_W-1:0] s3_total_r;
  logic [QE_W-1:0] s3_qmax_r;
  flags_t s3_flags_r;

  logic [SUM_W-2:0] magnitude;
  logic signed [EXP_W-1:0] lsb_exp;
  logic [31:0] rounded;
  logic [31:0] s4_sum_r;

  // Decode the terms
  always_comb begin
    flags = '{nan: 1'b0, pos_inf: 1'b0, neg_inf: 1'b0, finite: 1'b0, neg_zero: 1'b1};
    for (int t = 0; t < TERMS; t++) begin
      logic [7:0] e;
      logic nonzero;
      e = i_term[t][30:23];
      sign[t] = i_term[t][31] ^ i_neg[t];
      nonzero = i_valid[t] && e != 8'hFF && i_term[t][30:0] != '0;
      mant[t] = nonzero ? {e != 8'd0, i_term[t][22:0]} : '0;
      qexp[t] = QE_W'((e == 8'd0) ? 8'd1 : e) + QE_W'(i_shift[t]);
      if (i_valid[t] && e == 8'hFF) begin
        if (i_term[t][22:0] != '0) flags.nan = 1'b1;
        else if (sign[t]) flags.neg_inf = 1'b1;
        else flags.pos_inf = 1'b1;
      end
      if (nonzero) flags.finite = 1'b1;
      if (i_valid[t] && !sign[t]) flags.neg_zero = 1'b0;
    end
  end

  // Find the largest exponent
  always_comb begin
    logic [TERMS-1:0][QE_W-1:0] level;
    for (int t = 0; t < TERMS; t++) begin
      level[t] = (mant[t] != '0) ? qexp[t] : '0;
    end
    for (int span = 1; span < TERMS; span *= 2) begin
      for (int t = 0; t + span < TERMS; t += 2 * span) begin
        if (level[t+span] > level[t]) level[t] = level[t+span];
      end
    end
    qmax = level[0];
  end

  always_ff @(posedge i_clk) begin
    if (i_en[0]) begin
      s1_mant_r  <= mant;
      s1_qexp_r  <= qexp;
      s1_sign_r  <= sign;
      s1_qmax_r  <= qmax;
      s1_flags_r <= flags;
    end
  end

  // Align and sign each term
  always_comb begin
    for (int t = 0; t < TERMS; t++) begin
      logic [QE_W-1:0] distance;
      logic [P+G-1:0] field;
      logic [P+G-1:0] kept;
      logic sticky;
      distance = s1_qmax_r - s1_qexp_r[t];
      field = {s1_mant_r[t], G'(0)};
      if (distance >= QE_W'(P + G)) begin
        kept   = '0;
        sticky = field != '0;
      end else begin
        kept   = field >> distance;
        sticky = (field & ~({(P + G) {1'b1}} << distance)) != '0;
      end
      aligned[t] = s1_sign_r[t] ? -(AL_W + 1)'({kept, sticky}) : (AL_W + 1)'({kept, sticky});
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en[1]) begin
      s2_aligned_r <= aligned;
      s2_qmax_r <= s1_qmax_r;
      s2_flags_r <= s1_flags_r;
    end
  end

  // Sum the window exactly
  // Each signed term is added as its unsigned offset form, with the sign bit
  // inverted, and one constant takes the offsets back: x = {~x[AL_W], x[AL_W-1:0]}
  // - 2^AL_W. A carry-save tree brings the terms to two words and a carry-select
  // adder finishes them. Written as one chain of sums, the stage met the unit's
  // own estimate but missed the timing of the whole design.
  always_comb begin
    for (int t = 0; t < TERMS; t++) begin
      operands[t] = SUM_W'({~s2_aligned_r[t][AL_W], s2_aligned_r[t][AL_W-1:0]});
    end
    operands[TERMS] = SUM_W'(-(SUM_W + 1)'(TERMS) << AL_W);
  end

  pnp_csa #(
      .WIDTH(SUM_W),
      .COUNT(TERMS + 1)
  ) u_tree (
      .i_operands(operands),
      .o_sum     (tree_sum),
      .o_carry   (tree_carry)
  );

  pnp_csel_add #(
      .WIDTH(SUM_W),
      .LOW_W(SUM_W / 2)
  ) u_total (
      .i_clk(i_clk),
      .i_a  (tree_sum),
      .i_b  (tree_carry),
      .o_sum(total)
  );

  always_ff @(posedge i_clk) begin
    if (i_en[2]) begin
      s3_total_r <= total;
      s3_qmax_r  <= s2_qmax_r;
      s3_flags_r <= s2_flags_r;
    end
  end

  // Round once
  // The window LSB sits G + 1 bits below the anchor's significand LSB.
  assign magnitude = s3_total_r[SUM_W-1] ? (SUM_W - 1)'(-s3_total_r) : (SUM_W - 1)'(s3_total_r);
  assign lsb_exp   = EXP_W'(s3_qmax_r) - EXP_W'(150 + G + 1);

  pnp_fp_norm #(
      .W (SUM_W - 1),
      .EW(EXP_W)
  ) u_norm (
      .i_sign(s3_total_r[SUM_W-1]),
      .i_mag (magnitude),
      .i_exp (lsb_exp),
      .o_fp32(rounded)
  );

  always_ff @(posedge i_clk) begin
    if (i_en[3]) begin
      if (s3_flags_r.nan || (s3_flags_r.pos_inf && s3_flags_r.neg_inf)) begin
        s4_sum_r <= FP32_QNAN;
      end else if (s3_flags_r.pos_inf || s3_flags_r.neg_inf) begin
        s4_sum_r <= {s3_flags_r.neg_inf, 31'h7F800000};
      end else if (!s3_flags_r.finite) begin
        s4_sum_r <= {s3_flags_r.neg_zero, 31'd0};
      end else begin
        s4_sum_r <= rounded;
      end
    end
  end

  assign o_sum = s4_sum_r;

`ifndef SYNTHESIS
  // Check the tree against the sum as written
  function automatic logic [SUM_W-1:0] written_total(input logic [TERMS-1:0][AL_W:0] terms);
    logic signed [SUM_W-1:0] chain;
    chain = '0;
    for (int t = 0; t < TERMS; t++) begin
      chain += SUM_W'($signed(terms[t]));
    end
    return chain;
  endfunction

  a_total_as_written :
  assert property (@(posedge i_clk) !$isunknown(s2_aligned_r) |->
                   total == written_total(s2_aligned_r));
`endif

endmodule
