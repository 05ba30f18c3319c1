// Serial multiplier

module pnp_seq_mul #(
    parameter int unsigned A_W = 32,
    parameter int unsigned B_W = 16,
    parameter int unsigned DIGIT_W = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,
    input logic [A_W-1:0] i_a,
    input logic [B_W-1:0] i_b,
    output logic o_busy,
    output logic [A_W+B_W-1:0] o_p
);

  localparam int unsigned DIGITS = B_W / DIGIT_W;
  localparam int unsigned P_W = A_W + B_W;

  logic [A_W-1:0] a_r;
  logic [B_W-1:0] b_r;
  logic [P_W-1:0] p_r;
  logic [$clog2(DIGITS+1)-1:0] left_r;
  logic [A_W+DIGIT_W-1:0] partial;

  // One digit of the multiplier a cycle, most significant first
  assign partial = a_r * b_r[B_W-1-:DIGIT_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      left_r <= '0;
      a_r <= '0;
      b_r <= '0;
      p_r <= '0;
    end else if (i_start) begin
      left_r <= DIGITS[$bits(left_r)-1:0];
      a_r <= i_a;
      b_r <= i_b;
      p_r <= '0;
    end else if (left_r != 0) begin
      left_r <= left_r - 1'b1;
      b_r <= b_r << DIGIT_W;
      p_r <= (p_r << DIGIT_W) + P_W'(partial);
    end
  end

  assign o_busy = (left_r != 0);
  assign o_p = p_r;

  // Start only when idle
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);

endmodule
