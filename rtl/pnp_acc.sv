// Accumulator and output transform

module pnp_acc
  import pnp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input  logic i_p_valid,
    input  step_t i_p_step,
    input  psums_t i_p_data,
    input  logic i_job_valid,
    input  job_t i_job,
    output logic o_job_ready,
    output logic o_drain_valid,
    output drain_t o_drain,
    input  logic i_drain_ready,
    output logic o_drained_valid,
    output logic o_drained_buf,
    input  logic i_clear,
    output logic o_idle
);

  assign o_job_ready = '0;
  assign o_drain_valid = '0;
  assign o_drain = '0;
  assign o_drained_valid = '0;
  assign o_drained_buf = '0;
  assign o_idle = '0;

endmodule
