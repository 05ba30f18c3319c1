// Floating-point helpers

package pnp_fp_pkg;

  localparam logic [31:0] FP32_QNAN = 32'h7FC00000;
  localparam logic [15:0] FP16_QNAN = 16'h7E00;

  // Enabled cycles from operands to result
  localparam int unsigned FP_ADD_LAT = 3;
  localparam int unsigned FP_MUL_LAT = 4;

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

endpackage
