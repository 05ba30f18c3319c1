// Command processor flag FIFO

module pnp_cmd_fifo #(
    parameter int unsigned WIDTH = 9,
    parameter int unsigned DEPTH = 8,
    localparam int unsigned PW = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_push,
    input logic [WIDTH-1:0] i_data,
    input logic i_pop,
    output logic [WIDTH-1:0] o_data,
    output logic o_empty,
    output logic o_full
);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [PW-1:0] wr_ptr_r;
  logic [PW-1:0] rd_ptr_r;
  logic [PW:0] count_r;

  // Pointers and count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else if (i_flush) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= (wr_ptr_r == PW'(DEPTH - 1)) ? '0 : wr_ptr_r + 1'b1;
      end
      if (i_pop) begin
        rd_ptr_r <= (rd_ptr_r == PW'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
      end
      count_r <= count_r + (PW + 1)'(i_push) - (PW + 1)'(i_pop);
    end
  end

  // Storage
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      mem_r[wr_ptr_r] <= i_data;
    end
  end

  assign o_data  = mem_r[rd_ptr_r];
  assign o_empty = (count_r == '0);
  assign o_full  = (count_r == (PW + 1)'(DEPTH));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full || i_pop)
  else $error("pnp_cmd_fifo: push into a full FIFO");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty)
  else $error("pnp_cmd_fifo: pop from an empty FIFO");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= (PW + 1)'(DEPTH))
  else $error("pnp_cmd_fifo: count past depth");

endmodule
