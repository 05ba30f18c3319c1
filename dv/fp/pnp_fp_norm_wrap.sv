// Registered normalize block for unit synthesis

module pnp_fp_norm_wrap #(
    parameter int unsigned W  = 56,
    parameter int unsigned EW = 10
) (
    input  logic                 i_clk,
    input  logic                 i_sign,
    input  logic        [ W-1:0] i_mag,
    input  logic signed [EW-1:0] i_exp,
    output logic        [  31:0] o_fp32
);

  logic sign_r;
  logic [W-1:0] mag_r;
  logic signed [EW-1:0] exp_r;
  logic [31:0] rounded;
  logic [31:0] fp32_r;

  always_ff @(posedge i_clk) begin
    sign_r <= i_sign;
    mag_r  <= i_mag;
    exp_r  <= i_exp;
    fp32_r <= rounded;
  end

  pnp_fp_norm #(
      .W (W),
      .EW(EW)
  ) u_norm (
      .i_sign(sign_r),
      .i_mag (mag_r),
      .i_exp (exp_r),
      .o_fp32(rounded)
  );

  assign o_fp32 = fp32_r;

endmodule
