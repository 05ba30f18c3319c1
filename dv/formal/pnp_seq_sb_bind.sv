// Scoreboard ownership properties bound into the scoreboard

bind pnp_seq_sb pnp_seq_sb_props u_sb_props (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(i_clear),
    .i_load_valid(i_load_valid),
    .i_load_slot(i_load_slot),
    .i_load_ready(i_load_ready),
    .i_load_grant(o_load_grant),
    .i_store_valid(i_store_valid),
    .i_store_slot(i_store_slot),
    .i_store_ready(i_store_ready),
    .i_store_grant(o_store_grant),
    .i_task_valid(i_task_valid),
    .i_task_first({
      i_task_out_first, i_task_par_first, i_task_res_first, i_task_wgt_first, i_task_in_first
    }),
    .i_task_half({
      i_task_out_half, i_task_par_half, i_task_res_half, i_task_wgt_half, i_task_in_half
    }),
    .i_task_ready(i_task_ready),
    .i_task_grant(o_task_grant),
    .i_load_done_valid(i_load_done_valid),
    .i_load_done_slot(i_load_done_slot),
    .i_read_done_valid(i_read_done_valid),
    .i_read_done_slot(i_read_done_slot),
    .i_retire_valid(i_retire_valid),
    .i_retire_last({i_retire_wgt_last, i_retire_in_last}),
    .i_retire_half({i_retire_wgt_half, i_retire_in_half}),
    .i_job_valid(i_job_valid),
    .i_job_last({i_job_par_last, i_job_res_last, i_job_out_last}),
    .i_job_half({i_job_par_half, i_job_res_half, i_job_out_half}),
    .i_slot_state(o_slot_state)
);
