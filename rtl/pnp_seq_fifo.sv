// Task queue

module pnp_seq_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_push,
    input logic [WIDTH-1:0] i_data,
    output logic o_ready,
    output logic o_valid,
    output logic [WIDTH-1:0] o_data,
    input logic i_pop
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [DEPTH-1:0][WIDTH-1:0] mem_r;
  logic [PTR_W-1:0] rd_r;
  logic [PTR_W-1:0] wr_r;
  logic [PTR_W:0] count_r;
  logic push;
  logic pop;

  assign push = i_push && o_ready;
  assign pop  = i_pop && o_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      rd_r <= '0;
      wr_r <= '0;
      count_r <= '0;
    end else begin
      if (push) wr_r <= (wr_r == PTR_W'(DEPTH - 1)) ? '0 : wr_r + 1'b1;
      if (pop) rd_r <= (rd_r == PTR_W'(DEPTH - 1)) ? '0 : rd_r + 1'b1;
      count_r <= count_r + (PTR_W + 1)'(push) - (PTR_W + 1)'(pop);
    end
  end

  // Payload storage needs no reset: entries are read only after a push
  always_ff @(posedge i_clk) begin
    if (push) mem_r[wr_r] <= i_data;
  end

  assign o_ready = (count_r != (PTR_W + 1)'(DEPTH));
  assign o_valid = (count_r != 0);
  assign o_data  = mem_r[rd_r];

  // Occupancy
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= (PTR_W + 1)'(DEPTH));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);

endmodule
