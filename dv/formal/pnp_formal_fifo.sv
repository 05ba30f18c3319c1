// Environment FIFO of the formal harnesses

module pnp_formal_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_push,
    input logic [WIDTH-1:0] i_data,
    input logic i_pop,
    output logic [WIDTH-1:0] o_data,
    output logic o_empty,
    output logic o_full
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  logic [DEPTH-1:0][WIDTH-1:0] mem_r;
  logic [PTR_W-1:0] rd_r;
  logic [PTR_W-1:0] wr_r;
  logic [PTR_W:0] count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      rd_r <= '0;
      wr_r <= '0;
      count_r <= '0;
    end else begin
      if (i_push) begin
        mem_r[wr_r] <= i_data;
        wr_r <= (wr_r == PTR_W'(DEPTH - 1)) ? '0 : wr_r + 1'b1;
      end
      if (i_pop) rd_r <= (rd_r == PTR_W'(DEPTH - 1)) ? '0 : rd_r + 1'b1;
      count_r <= count_r + (PTR_W + 1)'(i_push) - (PTR_W + 1)'(i_pop);
    end
  end

  assign o_data  = mem_r[rd_r];
  assign o_empty = (count_r == 0);
  assign o_full  = (count_r == (PTR_W + 1)'(DEPTH));

endmodule
