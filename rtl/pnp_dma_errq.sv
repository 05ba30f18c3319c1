// DMA error queue

module pnp_dma_errq
  import pnp_pkg::*;
  import pnp_dma_pkg::*;
#(
    parameter int unsigned DEPTH = 32,
    localparam int unsigned PW = $clog2(DEPTH)
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_rd_valid,
    input  err_t i_rd,
    input  logic i_wr_valid,
    input  err_t i_wr,
    output logic o_err_valid,
    output err_t o_err,
    output logic o_empty
);

  err_t mem_r[DEPTH];
  logic [PW-1:0] wr_ptr_r;
  logic [PW-1:0] rd_ptr_r;
  logic [PW:0] count_r;
  logic out_valid_r;
  err_t out_r;

  logic pop;
  logic [1:0] pushes;
  logic [PW-1:0] wr_second;
  logic [PW-1:0] wr_slot;

  // Keep arrival order, with a read error first in a shared cycle
  assign pushes = 2'(i_rd_valid) + 2'(i_wr_valid);
  assign wr_second = wr_ptr_r + 1'b1;
  assign wr_slot = i_rd_valid ? wr_second : wr_ptr_r;
  assign pop = (count_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r <= '0;
      out_valid_r <= 1'b0;
    end else begin
      wr_ptr_r <= wr_ptr_r + PW'(pushes);
      if (pop) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      count_r <= count_r + (PW + 1)'(pushes) - (PW + 1)'(pop);
      out_valid_r <= pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      mem_r[wr_ptr_r] <= i_rd;
    end
    if (i_wr_valid) begin
      mem_r[wr_slot] <= i_wr;
    end
    if (pop) begin
      out_r <= mem_r[rd_ptr_r];
    end
  end

  assign o_err_valid = out_valid_r;
  assign o_err = out_r;
  assign o_empty = (count_r == '0) && !out_valid_r;

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   count_r + (PW + 1)'(pushes) <= (PW + 1)'(DEPTH) + (PW + 1)'(pop))
  else $error("pnp_dma_errq: error queue overflow");

endmodule
