// Command processor saturating counter

module pnp_cmd_satcount #(
    parameter int unsigned WIDTH = 32
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_inc,
    input logic i_clear,
    output logic [WIDTH-1:0] o_count
);

  logic [WIDTH-1:0] count_r;

  // Count and saturate
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (i_clear) begin
      count_r <= '0;
    end else if (i_inc && (count_r != '1)) begin
      count_r <= count_r + 1'b1;
    end
  end

  assign o_count = count_r;

  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r == '1 && !i_clear |=> count_r == '1)
  else $error("pnp_cmd_satcount: count left saturation without a clear");

endmodule
