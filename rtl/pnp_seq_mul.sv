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
  localparam int unsigned PART_W = A_W + DIGIT_W;

  logic [A_W-1:0] a_r;
  logic [B_W-1:0] b_r;
  logic [$clog2(DIGITS+1)-1:0] left_r;
  logic [PART_W-1:0] partial_r;
  logic partial_valid_r;
  logic [A_W-1:0] high_r;
  logic [B_W-1:0] low_r;
  logic [PART_W-1:0] sum;

  // Accumulate the partial product
  assign sum = PART_W'(high_r) + partial_r;

  // Take one digit a cycle, least significant first
  // Register the partial product, so that the digit product and the add fall in separate cycles.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      left_r <= '0;
      partial_valid_r <= 1'b0;
      a_r <= '0;
      b_r <= '0;
      partial_r <= '0;
      high_r <= '0;
      low_r <= '0;
    end else if (i_start) begin
      left_r <= DIGITS[$bits(left_r)-1:0];
      partial_valid_r <= 1'b0;
      a_r <= i_a;
      b_r <= i_b;
      high_r <= '0;
      low_r <= '0;
    end else begin
      partial_valid_r <= (left_r != 0);
      if (left_r != 0) begin
        left_r <= left_r - 1'b1;
        partial_r <= a_r * b_r[DIGIT_W-1:0];
        b_r <= b_r >> DIGIT_W;
      end
      if (partial_valid_r) begin
        high_r <= sum[PART_W-1:DIGIT_W];
        low_r  <= {sum[DIGIT_W-1:0], low_r[B_W-1:DIGIT_W]};
      end
    end
  end

  assign o_busy = (left_r != 0) || partial_valid_r;
  assign o_p = {high_r, low_r};

`ifndef SYNTHESIS
  // Check starts when idle
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);
`endif

endmodule
