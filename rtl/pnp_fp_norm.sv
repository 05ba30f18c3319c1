// FP32 normalize and round

module pnp_fp_norm #(
    parameter int unsigned W  = 56,
    parameter int unsigned EW = 10
) (
    input  logic                 i_sign,
    input  logic        [ W-1:0] i_mag,
    input  logic signed [EW-1:0] i_exp,
    output logic        [  31:0] o_fp32
);

  localparam int unsigned LZW = $clog2(W + 1);
  localparam int unsigned TREE = 1 << LZW;
  localparam int unsigned IW = ((EW > 10) ? EW : 10) + 3;
  localparam int unsigned FW = W + 24;
  localparam int unsigned SW = $clog2(FW + 1) + 1;

  logic [TREE-1:0] padded;
  logic [TREE-1:0][LZW-1:0] counts;
  logic [TREE-1:0] empty;
  logic [LZW-1:0] zeros;
  logic signed [IW-1:0] exp_wide;
  logic signed [IW-1:0] subnormal_cut;
  logic [W-1:0] subnormal_bits;
  logic [W-1:0] overflow_bits;
  logic subnormal;
  logic overflow;
  logic [W+25:0] normal_field;
  logic [23:0] normal_significand;
  logic normal_guard;
  logic normal_sticky;
  logic [W-1:0] below;
  logic guard;
  logic sticky;
  logic round_up;
  logic [30:0] truncated;
  logic [30:0] ones_below;

  // Keep the full widths. Only part of each is read.
  // verilator lint_off UNUSEDSIGNAL
  logic signed [IW-1:0] biased;
  logic signed [IW-1:0] shift_subnormal;
  logic [FW-1:0] subnormal_field;
  logic [23:0] significand;
  // verilator lint_on UNUSEDSIGNAL

  // Count leading zeros in a tree. A one below the magnitude caps the count at W.
  assign padded = {i_mag, 1'b1, {(TREE - W - 1) {1'b0}}};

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
  assign exp_wide = IW'(i_exp);
  assign subnormal_cut = -IW'(126) - exp_wide;

  always_comb begin
    for (int bit_index = 0; bit_index < W; bit_index++) begin
      subnormal_bits[bit_index] = i_mag[bit_index] && exp_wide >= IW'(-126 - bit_index);
      overflow_bits[bit_index]  = i_mag[bit_index] && exp_wide >= IW'(128 - bit_index);
    end
  end
  assign subnormal = subnormal_bits == '0;
  assign overflow = overflow_bits != '0;

  // Normal results: shift the leading one to the top
  assign normal_field = {i_mag, 26'd0} << zeros;
  assign normal_significand = normal_field[W+25-:24];
  assign normal_guard = normal_field[W+1];
  assign normal_sticky = normal_field[W:0] != '0;

  // Subnormal results: shift right to the fixed exponent, apart from the count
  assign shift_subnormal = (subnormal_cut > IW'(FW)) ? IW'(FW) : subnormal_cut;
  assign subnormal_field = {i_mag, 24'd0} >> shift_subnormal[SW-1:0];

  always_comb begin
    for (int bit_index = 0; bit_index < W; bit_index++) begin
      below[bit_index] = i_mag[bit_index] && exp_wide <= IW'(-151 - bit_index);
    end
  end

  assign significand = subnormal ? subnormal_field[24:1] : normal_significand;
  assign guard = subnormal ? subnormal_field[0] : normal_guard;
  assign sticky = subnormal ? below != '0 : normal_sticky;

  // Round to nearest even, carrying into the exponent
  assign biased = exp_wide + IW'(W + 126) - IW'(zeros);
  assign round_up = guard && (sticky || significand[0]);
  assign truncated = {subnormal ? 8'd0 : biased[7:0], significand[22:0]};

  // Increment through a prefix tree, because a plain increment is built as a ripple chain
  always_comb begin
    ones_below = {truncated[29:0], 1'b1};
    for (int distance = 1; distance < 31; distance *= 2) begin
      for (int bit_index = 30; bit_index >= distance; bit_index--) begin
        ones_below[bit_index] = ones_below[bit_index] && ones_below[bit_index-distance];
      end
    end
  end

  always_comb begin
    if (i_mag == '0) begin
      o_fp32 = {i_sign, 31'd0};
    end else if (overflow) begin
      o_fp32 = {i_sign, 31'h7F800000};
    end else begin
      o_fp32 = {i_sign, truncated ^ (ones_below & {31{round_up}})};
    end
  end

endmodule
