// Parameter buffer

module pnp_spad_pbuf
  import pnp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_wr_valid,
    input pbuf_addr_t i_wr_addr,
    input pbuf_word_t i_wr_data,
    input logic i_rd_valid,
    input pbuf_addr_t i_rd_addr,
    output pbuf_word_t o_rd_data,
    output logic o_rd_valid
);

  localparam int unsigned WORDS = 2 * PBUF_HALF_WORDS;
  localparam int unsigned HALF_BIT = PBUF_AW - 1;

  logic rd_valid_r;
  pbuf_addr_t rd_addr_r;
  logic rd_out_valid_r;

  // Register the read request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
      rd_out_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= i_rd_valid;
      rd_out_valid_r <= rd_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_addr_r <= i_rd_addr;
  end

  pnp_ram_2p #(
      .DEPTH(WORDS),
      .WIDTH(PBUF_WW)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (rd_valid_r),
      .i_raddr(rd_addr_r),
      .o_rdata(o_rd_data),
      .i_we   (i_wr_valid),
      .i_waddr(i_wr_addr),
      .i_wdata(i_wr_data)
  );

  assign o_rd_valid = rd_out_valid_r;

  // Assertions
  if (PBUF_RD_LAT != 2) begin : g_latency_check
    $error("the RAM stage and the output register give a read latency of two");
  end

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> ##PBUF_RD_LAT o_rd_valid);

  a_write_other_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_wr_valid && i_rd_valid && (i_wr_addr[HALF_BIT] == i_rd_addr[HALF_BIT])));

endmodule
