// Scoreboard formal harness

module pnp_seq_sb_formal
  import pnp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_load_valid,
    input slot_e i_load_slot,
    input logic i_load_ready,
    input logic i_store_valid,
    input slot_e i_store_slot,
    input logic i_store_ready,
    input logic i_task_valid,
    input logic [4:0] i_task_first,
    input logic [4:0] i_task_half,
    input logic i_task_ready,
    input logic i_load_done_valid,
    input slot_e i_load_done_slot,
    input logic i_read_done_valid,
    input slot_e i_read_done_slot,
    input logic i_retire_valid,
    input logic [1:0] i_retire_last,
    input logic [1:0] i_retire_half,
    input logic i_job_valid,
    input logic [2:0] i_job_last,
    input logic [2:0] i_job_half
);

  // Every input is free: requests, completions and releases may come in any
  // cycle and name any slot, and reset and clear may come at any time
  logic load_grant;
  logic store_grant;
  logic task_grant;
  logic task_wait_load;
  logic task_wait_out;
  slot_state_e [SLOTS-1:0] slot_state;

  pnp_seq_sb u_dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_load_valid(i_load_valid),
      .i_load_slot(i_load_slot),
      .i_load_ready(i_load_ready),
      .o_load_grant(load_grant),
      .i_store_valid(i_store_valid),
      .i_store_slot(i_store_slot),
      .i_store_ready(i_store_ready),
      .o_store_grant(store_grant),
      .i_task_valid(i_task_valid),
      .i_task_in_first(i_task_first[0]),
      .i_task_in_half(i_task_half[0]),
      .i_task_wgt_first(i_task_first[1]),
      .i_task_wgt_half(i_task_half[1]),
      .i_task_res_first(i_task_first[2]),
      .i_task_res_half(i_task_half[2]),
      .i_task_par_first(i_task_first[3]),
      .i_task_par_half(i_task_half[3]),
      .i_task_out_first(i_task_first[4]),
      .i_task_out_half(i_task_half[4]),
      .i_task_ready(i_task_ready),
      .o_task_grant(task_grant),
      .o_task_wait_load(task_wait_load),
      .o_task_wait_out(task_wait_out),
      .i_load_done_valid(i_load_done_valid),
      .i_load_done_slot(i_load_done_slot),
      .i_read_done_valid(i_read_done_valid),
      .i_read_done_slot(i_read_done_slot),
      .i_retire_valid(i_retire_valid),
      .i_retire_in_last(i_retire_last[0]),
      .i_retire_in_half(i_retire_half[0]),
      .i_retire_wgt_last(i_retire_last[1]),
      .i_retire_wgt_half(i_retire_half[1]),
      .i_job_valid(i_job_valid),
      .i_job_out_last(i_job_last[0]),
      .i_job_out_half(i_job_half[0]),
      .i_job_res_last(i_job_last[1]),
      .i_job_res_half(i_job_half[1]),
      .i_job_par_last(i_job_last[2]),
      .i_job_par_half(i_job_half[2]),
      .o_slot_state(slot_state)
  );

  pnp_seq_sb_props u_props (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_load_valid(i_load_valid),
      .i_load_slot(i_load_slot),
      .i_load_ready(i_load_ready),
      .i_load_grant(load_grant),
      .i_store_valid(i_store_valid),
      .i_store_slot(i_store_slot),
      .i_store_ready(i_store_ready),
      .i_store_grant(store_grant),
      .i_task_valid(i_task_valid),
      .i_task_first(i_task_first),
      .i_task_half(i_task_half),
      .i_task_ready(i_task_ready),
      .i_task_grant(task_grant),
      .i_load_done_valid(i_load_done_valid),
      .i_load_done_slot(i_load_done_slot),
      .i_read_done_valid(i_read_done_valid),
      .i_read_done_slot(i_read_done_slot),
      .i_retire_valid(i_retire_valid),
      .i_retire_last(i_retire_last),
      .i_retire_half(i_retire_half),
      .i_job_valid(i_job_valid),
      .i_job_last(i_job_last),
      .i_job_half(i_job_half),
      .i_slot_state(slot_state)
  );

  // The proof starts from the declared value, so that reset is asserted in its first cycle
  /* verilator lint_off PROCASSINIT */
  logic init_r = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // Unused outputs of the scoreboard
  logic unused_waits;
  assign unused_waits = task_wait_load ^ task_wait_out;

`ifdef FORMAL_COVER
  // Tasks granted on IN0 while compute holds it, as with a kept input
  logic [1:0] in0_uses_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || (slot_state[SLOT_IN0] != SLOT_USER)) begin
      in0_uses_r <= '0;
    end else if (task_grant && i_task_ready && !i_task_first[0] && !i_task_half[0] &&
                 (in0_uses_r != 2'd3)) begin
      in0_uses_r <= in0_uses_r + 2'd1;
    end
  end

  // Every slot passes through each state, and a load and a task are granted
  always_ff @(posedge i_clk) begin
    if (i_rst_n && !i_clear) begin
      cover (in0_uses_r == 2'd2 && i_retire_valid && i_retire_last[0] && !i_retire_half[0]);
      cover (slot_state[SLOT_IN1] == SLOT_USER && slot_state[SLOT_OUT1] == SLOT_DMA);
      cover (slot_state[SLOT_WGT0] == SLOT_READY && slot_state[SLOT_PAR1] == SLOT_USER);
      cover (task_grant && i_task_ready && i_task_first == 5'b11111);
      cover (load_grant && i_load_ready && store_grant && i_store_ready);
    end
  end
`endif

endmodule
