// Command processor

module pnp_cmd
  import pnp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input  logic i_apb_psel,
    input  logic i_apb_penable,
    input  logic i_apb_pwrite,
    input  logic [APB_AW-1:0] i_apb_paddr,
    input  logic [APB_DW-1:0] i_apb_pwdata,
    input  logic [APB_DW/8-1:0] i_apb_pstrb,
    input  logic [2:0] i_apb_pprot,
    output logic [APB_DW-1:0] o_apb_prdata,
    output logic o_apb_pready,
    output logic o_apb_pslverr,
    output logic o_fetch_valid,
    output addr_t o_fetch_addr,
    output idx_t o_fetch_idx,
    input  logic i_fetch_ready,
    input  logic i_fetch_beat_valid,
    input  logic [AXI_DW-1:0] i_fetch_beat_data,
    input  logic i_fetch_beat_last,
    output logic o_desc_valid,
    output desc_t o_desc,
    output idx_t o_desc_idx,
    input  logic i_desc_ready,
    input  logic i_desc_done_valid,
    input  idx_t i_desc_done_idx,
    input  logic i_inval_valid,
    input  idx_t i_inval_idx,
    input  inval_e i_inval_code,
    input  logic i_dma_err_valid,
    input  err_code_e i_dma_err_code,
    input  idx_t i_dma_err_idx,
    input  addr_t i_dma_err_addr,
    output logic o_abort,
    output logic o_drop_valid,
    output idx_t o_drop_idx,
    output idx_t o_cons_idx,
    output idx_t o_ring_mask,
    output logic o_clear,
    input  logic i_seq_idle,
    input  logic i_dma_idle,
    input  logic i_dp_idle,
    input  logic i_mac_busy,
    input  logic i_stall_load,
    input  logic i_stall_store,
    input  logic i_stall_ar,
    input  logic i_stall_w,
    output logic o_irq_done,
    output logic o_irq_error
);

  assign o_apb_prdata = '0;
  assign o_apb_pready = '0;
  assign o_apb_pslverr = '0;
  assign o_fetch_valid = '0;
  assign o_fetch_addr = '0;
  assign o_fetch_idx = '0;
  assign o_desc_valid = '0;
  assign o_desc = '0;
  assign o_desc_idx = '0;
  assign o_abort = '0;
  assign o_drop_valid = '0;
  assign o_drop_idx = '0;
  assign o_cons_idx = '0;
  assign o_ring_mask = '0;
  assign o_clear = '0;
  assign o_irq_done = '0;
  assign o_irq_error = '0;

endmodule
