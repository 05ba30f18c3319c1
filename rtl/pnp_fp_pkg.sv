// Floating-point helpers

package pnp_fp_pkg;

  localparam logic [31:0] FP32_QNAN = 32'h7FC00000;
  localparam logic [15:0] FP16_QNAN = 16'h7E00;

  // Enabled cycles from operands to result
  localparam int unsigned FP_ADD_LAT = 3;
  localparam int unsigned FP_ADD_SPLIT_LAT = 4;
  localparam int unsigned FP_MUL_LAT = 4;

  // Normalized value ahead of rounding: exponent and fraction, the bit below
  // them and whether any bit further down is set
  typedef struct packed {
    logic sign;
    logic zero;
    logic overflow;
    logic [30:0] truncated;
    logic guard;
    logic sticky;
  } fp32_unrounded_t;

  // Classify without the sign bit
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic fp32_is_nan(input logic [31:0] value);
    return value[30:23] == 8'hFF && value[22:0] != '0;
  endfunction

  function automatic logic fp32_is_inf(input logic [31:0] value);
    return value[30:23] == 8'hFF && value[22:0] == '0;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [31:0] fp16_to_fp32(input logic [15:0] value);
    logic [ 4:0] exponent;
    logic [ 9:0] fraction;
    logic [ 3:0] top;
    logic [22:0] shifted;
    exponent = value[14:10];
    fraction = value[9:0];

    // Find the leading one of a subnormal
    top = '0;
    for (int bit_index = 0; bit_index < 10; bit_index++) begin
      if (fraction[bit_index]) top = 4'(bit_index);
    end
    shifted = 23'({fraction, 13'd0} << (4'd10 - top));

    if (exponent == 5'h1F) begin
      return fraction != '0 ? FP32_QNAN : {value[15], 31'h7F800000};
    end else if (exponent != '0) begin
      return {value[15], 8'(exponent) + 8'd112, fraction, 13'd0};
    end else if (fraction != '0) begin
      return {value[15], 8'(top) + 8'd103, shifted};
    end
    return {value[15], 31'd0};
  endfunction

  function automatic logic [15:0] fp32_to_fp16(input logic [31:0] value);
    logic [7:0] exponent;
    logic [23:0] mantissa;
    logic [4:0] shift;
    // verilator lint_off UNUSEDSIGNAL
    logic [49:0] field;
    // verilator lint_on UNUSEDSIGNAL
    logic [10:0] kept;
    logic round_up;
    logic [14:0] magnitude;
    exponent = value[30:23];
    mantissa = {exponent != '0, value[22:0]};

    // Shift to the FP16 grid, normal or subnormal
    if (exponent > 8'd112) begin
      shift = 5'd13;
    end else if (exponent < 8'd101) begin
      shift = 5'd26;
    end else begin
      shift = 5'(8'd126 - exponent);
    end
    field = {mantissa, 26'd0} >> shift;
    kept = field[36:26];

    // Round to nearest even, carrying into the exponent
    round_up = field[25] && (field[24:0] != '0 || kept[0]);
    magnitude = {(exponent > 8'd112) ? 5'(exponent - 8'd113) : 5'd0, 10'd0} + 15'(kept) + 15'(round_up);

    if (exponent == 8'hFF && value[22:0] != '0) begin
      return FP16_QNAN;
    end else if (exponent >= 8'd143) begin
      return {value[31], 15'h7C00};
    end
    return {value[31], magnitude};
  endfunction

  // Magnitude, count, exponent and shift widths of the normalize step
  localparam int unsigned NORM_W = 48;
  localparam int unsigned NORM_LZW = $clog2(NORM_W + 1);
  localparam int unsigned NORM_TREE = 1 << NORM_LZW;
  localparam int unsigned NORM_IW = 13;
  localparam int unsigned NORM_FW = NORM_W + 24;
  localparam int unsigned NORM_SW = $clog2(NORM_FW + 1) + 1;

  // Normalize sign * mag * 2^exp for FP32. A narrower magnitude is passed in
  // the top bits with its exponent lowered to match, and the constant bits
  // below it fall away in synthesis.
  function automatic fp32_unrounded_t fp32_normalize(input logic sign, input logic [NORM_W-1:0] mag,
                                                     input logic signed [9:0] exp);
    fp32_unrounded_t result;
    logic [NORM_TREE-1:0] padded;
    logic [NORM_TREE-1:0][NORM_LZW-1:0] counts;
    logic [NORM_TREE-1:0] empty;
    logic [NORM_LZW-1:0] zeros;
    logic signed [NORM_IW-1:0] exp_wide;
    logic signed [NORM_IW-1:0] subnormal_cut;
    logic [NORM_W-1:0] subnormal_bits;
    logic [NORM_W-1:0] overflow_bits;
    logic [NORM_W-1:0] below;
    logic subnormal;
    logic [NORM_W+25:0] normal_field;
    // verilator lint_off UNUSEDSIGNAL
    logic signed [NORM_IW-1:0] biased;
    logic signed [NORM_IW-1:0] shift_subnormal;
    logic [NORM_FW-1:0] subnormal_field;
    // verilator lint_on UNUSEDSIGNAL

    // Count leading zeros in a tree. A one below the magnitude caps the count at NORM_W.
    padded = {mag, 1'b1, {(NORM_TREE - NORM_W - 1) {1'b0}}};
    for (int bit_index = 0; bit_index < NORM_TREE; bit_index++) begin
      empty[bit_index]  = !padded[bit_index];
      counts[bit_index] = '0;
    end
    for (int level = 0; level < NORM_LZW; level++) begin
      for (int group = 0; group < (NORM_TREE >> (level + 1)); group++) begin
        if (empty[(2*group+1)<<level]) begin
          counts[(2*group)<<level] = counts[(2*group)<<level] | (NORM_LZW'(1) << level);
        end else begin
          counts[(2*group)<<level] = counts[(2*group+1)<<level];
        end
        empty[(2*group)<<level] = empty[(2*group+1)<<level] && empty[(2*group)<<level];
      end
    end
    zeros = counts[0];

    // Classify by comparing the exponent with constants, apart from the count
    exp_wide = NORM_IW'(exp);
    subnormal_cut = -NORM_IW'(126) - exp_wide;
    for (int bit_index = 0; bit_index < NORM_W; bit_index++) begin
      subnormal_bits[bit_index] = mag[bit_index] && exp_wide >= NORM_IW'(-126 - bit_index);
      overflow_bits[bit_index] = mag[bit_index] && exp_wide >= NORM_IW'(128 - bit_index);
      below[bit_index] = mag[bit_index] && exp_wide <= NORM_IW'(-151 - bit_index);
    end
    subnormal = subnormal_bits == '0;

    // Shift a normal value's leading one to the top, a subnormal one right to
    // the fixed exponent
    normal_field = {mag, 26'd0} << zeros;
    shift_subnormal = (subnormal_cut > NORM_IW'(NORM_FW)) ? NORM_IW'(NORM_FW) : subnormal_cut;
    subnormal_field = {mag, 24'd0} >> shift_subnormal[NORM_SW-1:0];
    biased = exp_wide + NORM_IW'(NORM_W + 126) - NORM_IW'(zeros);

    result.sign = sign;
    result.zero = mag == '0;
    result.overflow = overflow_bits != '0;
    if (subnormal) begin
      result.truncated = {8'd0, subnormal_field[23:1]};
      result.guard = subnormal_field[0];
      result.sticky = below != '0;
    end else begin
      result.truncated = {biased[7:0], normal_field[NORM_W+24-:23]};
      result.guard = normal_field[NORM_W+1];
      result.sticky = normal_field[NORM_W:0] != '0;
    end
    return result;
  endfunction

  // Round to nearest even through a prefix-tree increment, because a plain
  // increment is built as a ripple chain. A carry out of the fraction raises the
  // exponent, up to infinity.
  function automatic logic [31:0] fp32_round(input fp32_unrounded_t value);
    logic round_up;
    logic [30:0] ones_below;
    round_up   = value.guard && (value.sticky || value.truncated[0]);
    ones_below = {value.truncated[29:0], 1'b1};
    for (int distance = 1; distance < 31; distance *= 2) begin
      for (int bit_index = 30; bit_index >= distance; bit_index--) begin
        ones_below[bit_index] = ones_below[bit_index] && ones_below[bit_index-distance];
      end
    end
    if (value.zero) return {value.sign, 31'd0};
    if (value.overflow) return {value.sign, 31'h7F800000};
    return {value.sign, value.truncated ^ (ones_below & {31{round_up}})};
  endfunction

endpackage
