// AXI4 DMA

module pnp_dma
  import pnp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    output logic [AXI_IDW-1:0] o_axi_awid,
    output addr_t o_axi_awaddr,
    output logic [7:0] o_axi_awlen,
    output logic [2:0] o_axi_awsize,
    output logic [1:0] o_axi_awburst,
    output logic o_axi_awlock,
    output logic [3:0] o_axi_awcache,
    output logic [2:0] o_axi_awprot,
    output logic o_axi_awvalid,
    input  logic i_axi_awready,
    output logic [AXI_DW-1:0] o_axi_wdata,
    output logic [AXI_SW-1:0] o_axi_wstrb,
    output logic o_axi_wlast,
    output logic o_axi_wvalid,
    input  logic i_axi_wready,
    input  logic [AXI_IDW-1:0] i_axi_bid,
    input  logic [1:0] i_axi_bresp,
    input  logic i_axi_bvalid,
    output logic o_axi_bready,
    output logic [AXI_IDW-1:0] o_axi_arid,
    output addr_t o_axi_araddr,
    output logic [7:0] o_axi_arlen,
    output logic [2:0] o_axi_arsize,
    output logic [1:0] o_axi_arburst,
    output logic o_axi_arlock,
    output logic [3:0] o_axi_arcache,
    output logic [2:0] o_axi_arprot,
    output logic o_axi_arvalid,
    input  logic i_axi_arready,
    input  logic [AXI_IDW-1:0] i_axi_rid,
    input  logic [AXI_DW-1:0] i_axi_rdata,
    input  logic [1:0] i_axi_rresp,
    input  logic i_axi_rlast,
    input  logic i_axi_rvalid,
    output logic o_axi_rready,
    input  logic i_fetch_valid,
    input  addr_t i_fetch_addr,
    input  idx_t i_fetch_idx,
    output logic o_fetch_ready,
    output logic o_fetch_beat_valid,
    output logic [AXI_DW-1:0] o_fetch_beat_data,
    output logic o_fetch_beat_last,
    input  logic i_load_valid,
    input  dma_task_t i_load,
    output logic o_load_ready,
    output logic o_load_done_valid,
    output slot_e o_load_done_slot,
    input  logic i_store_valid,
    input  dma_task_t i_store,
    output logic o_store_ready,
    output logic o_store_read_done_valid,
    output slot_e o_store_read_done_slot,
    output logic o_store_done_valid,
    output idx_t o_store_done_idx,
    output logic o_store_done_last,
    output logic o_err_valid,
    output err_code_e o_err_code,
    output idx_t o_err_idx,
    output addr_t o_err_addr,
    input  logic i_abort,
    input  logic i_drop_valid,
    input  idx_t i_drop_idx,
    input  idx_t i_cons_idx,
    input  idx_t i_ring_mask,
    input  logic i_clear,
    output logic o_idle,
    output logic [DMA_WR_PORTS-1:0] o_spw_valid,
    output spad_addr_t [DMA_WR_PORTS-1:0] o_spw_addr,
    output spad_word_t [DMA_WR_PORTS-1:0] o_spw_data,
    input  logic [DMA_WR_PORTS-1:0] i_spw_gnt,
    output logic [DMA_RD_PORTS-1:0] o_spr_valid,
    output spad_addr_t [DMA_RD_PORTS-1:0] o_spr_addr,
    input  logic [DMA_RD_PORTS-1:0] i_spr_gnt,
    input  spad_word_t [DMA_RD_PORTS-1:0] i_spr_rdata,
    input  logic [DMA_RD_PORTS-1:0] i_spr_rvalid,
    output logic o_wbw_valid,
    output wbuf_addr_t o_wbw_addr,
    output wbuf_word_t o_wbw_data,
    output logic o_pbw_valid,
    output pbuf_addr_t o_pbw_addr,
    output pbuf_word_t o_pbw_data,
    output logic o_stall_ar,
    output logic o_stall_w
);

  assign o_axi_awid = '0;
  assign o_axi_awaddr = '0;
  assign o_axi_awlen = '0;
  assign o_axi_awsize = '0;
  assign o_axi_awburst = '0;
  assign o_axi_awlock = '0;
  assign o_axi_awcache = '0;
  assign o_axi_awprot = '0;
  assign o_axi_awvalid = '0;
  assign o_axi_wdata = '0;
  assign o_axi_wstrb = '0;
  assign o_axi_wlast = '0;
  assign o_axi_wvalid = '0;
  assign o_axi_bready = '0;
  assign o_axi_arid = '0;
  assign o_axi_araddr = '0;
  assign o_axi_arlen = '0;
  assign o_axi_arsize = '0;
  assign o_axi_arburst = '0;
  assign o_axi_arlock = '0;
  assign o_axi_arcache = '0;
  assign o_axi_arprot = '0;
  assign o_axi_arvalid = '0;
  assign o_axi_rready = '0;
  assign o_fetch_ready = '0;
  assign o_fetch_beat_valid = '0;
  assign o_fetch_beat_data = '0;
  assign o_fetch_beat_last = '0;
  assign o_load_ready = '0;
  assign o_load_done_valid = '0;
  assign o_load_done_slot = SLOT_IN0;
  assign o_store_ready = '0;
  assign o_store_read_done_valid = '0;
  assign o_store_read_done_slot = SLOT_IN0;
  assign o_store_done_valid = '0;
  assign o_store_done_idx = '0;
  assign o_store_done_last = '0;
  assign o_err_valid = '0;
  assign o_err_code = ERR_NONE;
  assign o_err_idx = '0;
  assign o_err_addr = '0;
  assign o_idle = '0;
  assign o_spw_valid = '0;
  assign o_spw_addr = '0;
  assign o_spw_data = '0;
  assign o_spr_valid = '0;
  assign o_spr_addr = '0;
  assign o_wbw_valid = '0;
  assign o_wbw_addr = '0;
  assign o_wbw_data = '0;
  assign o_pbw_valid = '0;
  assign o_pbw_addr = '0;
  assign o_pbw_data = '0;
  assign o_stall_ar = '0;
  assign o_stall_w = '0;

endmodule
