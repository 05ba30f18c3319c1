// Tiler, sequencer and scoreboard

module pnp_seq
  import pnp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input  logic i_desc_valid,
    input  desc_t i_desc,
    input  idx_t i_desc_idx,
    output logic o_desc_ready,
    output logic o_desc_done_valid,
    output idx_t o_desc_done_idx,
    output logic o_inval_valid,
    output idx_t o_inval_idx,
    output inval_e o_inval_code,
    input  logic i_abort,
    input  logic i_drop_valid,
    input  idx_t i_drop_idx,
    input  idx_t i_cons_idx,
    input  idx_t i_ring_mask,
    input  logic i_clear,
    output logic o_idle,
    output logic o_load_valid,
    output dma_task_t o_load,
    input  logic i_load_ready,
    input  logic i_load_done_valid,
    input  slot_e i_load_done_slot,
    output logic o_store_valid,
    output dma_task_t o_store,
    input  logic i_store_ready,
    input  logic i_store_read_done_valid,
    input  slot_e i_store_read_done_slot,
    input  logic i_store_done_valid,
    input  idx_t i_store_done_idx,
    input  logic i_store_done_last,
    output logic o_kreq_valid,
    output kreq_t o_kreq,
    input  logic i_kreq_ready,
    input  logic i_kset_full,
    output logic o_step_valid,
    output step_t o_step,
    input  logic i_step_ready,
    input  logic i_retire_valid,
    input  logic i_retire_task_last,
    output logic o_job_valid,
    output job_t o_job,
    input  logic i_job_ready,
    input  logic i_drained_valid,
    input  logic i_drained_buf,
    input  logic i_job_done_valid,
    input  job_t i_job_done,
    output logic o_stall_load,
    output logic o_stall_store
);

  assign o_desc_ready = '0;
  assign o_desc_done_valid = '0;
  assign o_desc_done_idx = '0;
  assign o_inval_valid = '0;
  assign o_inval_idx = '0;
  assign o_inval_code = inval_e'(0);
  assign o_idle = '0;
  assign o_load_valid = '0;
  assign o_load = '0;
  assign o_store_valid = '0;
  assign o_store = '0;
  assign o_kreq_valid = '0;
  assign o_kreq = '0;
  assign o_step_valid = '0;
  assign o_step = '0;
  assign o_job_valid = '0;
  assign o_job = '0;
  assign o_stall_load = '0;
  assign o_stall_store = '0;

endmodule
