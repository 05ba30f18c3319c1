// Kernel transform

module pnp_ktx
  import pnp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input  logic i_kreq_valid,
    input  kreq_t i_kreq,
    output logic o_kreq_ready,
    output logic o_kset_full,
    output logic o_wbr_valid,
    output wbuf_addr_t o_wbr_addr,
    input  wbuf_word_t [1:0] i_wbr_rdata,
    input  logic i_wbr_rvalid,
    output logic o_wset_valid,
    output logic [3:0] o_wset_group,
    output logic o_wset_all,
    output wset_t o_wset_data,
    input  logic i_swapped,
    output logic o_wsum_valid,
    output logic o_wsum_buf,
    output wsums_t o_wsum,
    input  logic i_wsum_ready,
    input  logic i_clear,
    output logic o_idle
);

  assign o_kreq_ready = '0;
  assign o_kset_full = '0;
  assign o_wbr_valid = '0;
  assign o_wbr_addr = '0;
  assign o_wset_valid = '0;
  assign o_wset_group = '0;
  assign o_wset_all = '0;
  assign o_wset_data = '0;
  assign o_wsum_valid = '0;
  assign o_wsum_buf = '0;
  assign o_wsum = '0;
  assign o_idle = '0;

endmodule
