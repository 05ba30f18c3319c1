// Synchronous FIFO

module pnp_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned PW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_push,
    input logic [WIDTH-1:0] i_data,
    input logic i_pop,
    output logic [WIDTH-1:0] o_data,
    output logic o_empty,
    output logic o_full,
    output logic [PW:0] o_count
);

  logic [DEPTH-1:0][WIDTH-1:0] mem_r;
  logic [PW-1:0] wr_ptr_r;
  logic [PW-1:0] rd_ptr_r;
  logic [PW:0] count_r;

  // Pointers and count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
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

  // Store the payload
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      mem_r[wr_ptr_r] <= i_data;
    end
  end

  assign o_data  = mem_r[rd_ptr_r];
  assign o_empty = (count_r == '0);
  assign o_full  = (count_r == (PW + 1)'(DEPTH));
  assign o_count = count_r;

`ifndef SYNTHESIS
  logic push_ok;
  logic pop_ok;
  logic count_ok;
  logic ptr_ok;

  // Check push and pop
  assign push_ok  = !i_push || !o_full || i_pop;
  assign pop_ok   = !i_pop || !o_empty;
  assign count_ok = count_r <= (PW + 1)'(DEPTH);
  assign ptr_ok   = (wr_ptr_r == rd_ptr_r) == (o_empty || o_full);

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n && !i_clear) begin
      assert (push_ok);
      assert (pop_ok);
      assert (count_ok);
      assert (ptr_ok);
    end
  end
`else
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) push_ok)
  else $error("pnp_fifo: push into a full FIFO");
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) pop_ok)
  else $error("pnp_fifo: pop from an empty FIFO");
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) count_ok)
  else $error("pnp_fifo: count past the depth");
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) ptr_ok)
  else $error("pnp_fifo: pointers disagree with the count");
`endif
`endif

endmodule
