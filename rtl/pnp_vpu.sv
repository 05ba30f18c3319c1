// Vector post-processing

module pnp_vpu
  import pnp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input  logic i_drain_valid,
    input  drain_t i_drain,
    output logic o_drain_ready,
    input  logic i_wsum_valid,
    input  logic i_wsum_buf,
    input  wsums_t i_wsum,
    output logic o_wsum_ready,
    output logic o_pbr_valid,
    output pbuf_addr_t o_pbr_addr,
    input  pbuf_word_t i_pbr_rdata,
    input  logic i_pbr_rvalid,
    output logic [VPU_WR_PORTS-1:0] o_spw_valid,
    output spad_addr_t [VPU_WR_PORTS-1:0] o_spw_addr,
    output spad_word_t [VPU_WR_PORTS-1:0] o_spw_data,
    input  logic [VPU_WR_PORTS-1:0] i_spw_gnt,
    output logic [VPU_RD_PORTS-1:0] o_spr_valid,
    output spad_addr_t [VPU_RD_PORTS-1:0] o_spr_addr,
    input  logic [VPU_RD_PORTS-1:0] i_spr_gnt,
    input  spad_word_t [VPU_RD_PORTS-1:0] i_spr_rdata,
    input  logic [VPU_RD_PORTS-1:0] i_spr_rvalid,
    output logic o_job_done_valid,
    output job_t o_job_done,
    input  logic i_clear,
    output logic o_idle
);

  assign o_drain_ready = '0;
  assign o_wsum_ready = '0;
  assign o_pbr_valid = '0;
  assign o_pbr_addr = '0;
  assign o_spw_valid = '0;
  assign o_spw_addr = '0;
  assign o_spw_data = '0;
  assign o_spr_valid = '0;
  assign o_spr_addr = '0;
  assign o_job_done_valid = '0;
  assign o_job_done = '0;
  assign o_idle = '0;

endmodule
