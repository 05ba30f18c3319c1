// MAC array

module pnp_mac
  import pnp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input  logic i_v_valid,
    input  step_t i_v_step,
    input  vin_t i_v_data,
    input  logic i_wset_valid,
    input  logic [3:0] i_wset_group,
    input  logic i_wset_all,
    input  wset_t i_wset_data,
    output logic o_swapped,
    output logic o_p_valid,
    output step_t o_p_step,
    output psums_t o_p_data,
    output logic o_busy,
    input  logic i_clear,
    output logic o_idle
);

  assign o_swapped = '0;
  assign o_p_valid = '0;
  assign o_p_step = '0;
  assign o_p_data = '0;
  assign o_busy = '0;
  assign o_idle = '0;

endmodule
