// Input transform

module pnp_itx
  import pnp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input  logic i_step_valid,
    input  step_t i_step,
    output logic o_step_ready,
    output logic [ITX_PORTS-1:0] o_sp_valid,
    output spad_addr_t [ITX_PORTS-1:0] o_sp_addr,
    input  logic [ITX_PORTS-1:0] i_sp_gnt,
    input  spad_word_t [ITX_PORTS-1:0] i_sp_rdata,
    input  logic [ITX_PORTS-1:0] i_sp_rvalid,
    output logic o_v_valid,
    output step_t o_v_step,
    output vin_t o_v_data,
    output logic o_retire_valid,
    output logic o_retire_task_last,
    input  logic i_clear,
    output logic o_idle
);

  assign o_step_ready = '0;
  assign o_sp_valid = '0;
  assign o_sp_addr = '0;
  assign o_v_valid = '0;
  assign o_v_step = '0;
  assign o_v_data = '0;
  assign o_retire_valid = '0;
  assign o_retire_task_last = '0;
  assign o_idle = '0;

endmodule
