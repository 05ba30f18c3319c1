// Scratchpad, weight and parameter buffers

module pnp_spad
  import pnp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input  logic [ITX_PORTS-1:0] i_itx_valid,
    input  spad_addr_t [ITX_PORTS-1:0] i_itx_addr,
    output logic [ITX_PORTS-1:0] o_itx_gnt,
    output spad_word_t [ITX_PORTS-1:0] o_itx_rdata,
    output logic [ITX_PORTS-1:0] o_itx_rvalid,
    input  logic [VPU_WR_PORTS-1:0] i_vpw_valid,
    input  spad_addr_t [VPU_WR_PORTS-1:0] i_vpw_addr,
    input  spad_word_t [VPU_WR_PORTS-1:0] i_vpw_data,
    output logic [VPU_WR_PORTS-1:0] o_vpw_gnt,
    input  logic [VPU_RD_PORTS-1:0] i_vpr_valid,
    input  spad_addr_t [VPU_RD_PORTS-1:0] i_vpr_addr,
    output logic [VPU_RD_PORTS-1:0] o_vpr_gnt,
    output spad_word_t [VPU_RD_PORTS-1:0] o_vpr_rdata,
    output logic [VPU_RD_PORTS-1:0] o_vpr_rvalid,
    input  logic [DMA_WR_PORTS-1:0] i_dmw_valid,
    input  spad_addr_t [DMA_WR_PORTS-1:0] i_dmw_addr,
    input  spad_word_t [DMA_WR_PORTS-1:0] i_dmw_data,
    output logic [DMA_WR_PORTS-1:0] o_dmw_gnt,
    input  logic [DMA_RD_PORTS-1:0] i_dmr_valid,
    input  spad_addr_t [DMA_RD_PORTS-1:0] i_dmr_addr,
    output logic [DMA_RD_PORTS-1:0] o_dmr_gnt,
    output spad_word_t [DMA_RD_PORTS-1:0] o_dmr_rdata,
    output logic [DMA_RD_PORTS-1:0] o_dmr_rvalid,
    input  logic i_wbw_valid,
    input  wbuf_addr_t i_wbw_addr,
    input  wbuf_word_t i_wbw_data,
    input  logic i_wbr_valid,
    input  wbuf_addr_t i_wbr_addr,
    output wbuf_word_t [1:0] o_wbr_rdata,
    output logic o_wbr_rvalid,
    input  logic i_pbw_valid,
    input  pbuf_addr_t i_pbw_addr,
    input  pbuf_word_t i_pbw_data,
    input  logic i_pbr_valid,
    input  pbuf_addr_t i_pbr_addr,
    output pbuf_word_t o_pbr_rdata,
    output logic o_pbr_rvalid
);

  assign o_itx_gnt = '0;
  assign o_itx_rdata = '0;
  assign o_itx_rvalid = '0;
  assign o_vpw_gnt = '0;
  assign o_vpr_gnt = '0;
  assign o_vpr_rdata = '0;
  assign o_vpr_rvalid = '0;
  assign o_dmw_gnt = '0;
  assign o_dmr_gnt = '0;
  assign o_dmr_rdata = '0;
  assign o_dmr_rvalid = '0;
  assign o_wbr_rdata = '0;
  assign o_wbr_rvalid = '0;
  assign o_pbr_rdata = '0;
  assign o_pbr_rvalid = '0;

endmodule
