// Scoreboard properties bound into the sequencer

bind pnp_seq pnp_seq_props u_seq_props (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(i_clear),
    .i_slot_state(slot_state),
    .i_slot_lo(slot_lo_r),
    .i_slot_hi(slot_hi_r),
    .i_load_issue(lq_pop),
    .i_load_slot(lq_head.work.slot),
    .i_store_issue(sq_pop),
    .i_store_slot(sq_head.work.slot),
    .i_task_start(cq_pop),
    .i_task_first({
      cq_head.out_first, cq_head.par_first, cq_head.res_first, cq_head.wgt_first, cq_head.in_first
    }),
    .i_task_half({
      cq_head.out_half, cq_head.par_half, cq_head.res_half, cq_head.wgt_half, cq_head.in_half
    }),
    .i_retire(retire_fire),
    .i_retire_last({rq_head.wgt_last, rq_head.in_last}),
    .i_retire_half({rq_head.wgt_half, rq_head.in_half}),
    .i_load_done_valid(i_load_done_valid),
    .i_load_done_slot(i_load_done_slot),
    .i_store_read_done_valid(i_store_read_done_valid),
    .i_store_read_done_slot(i_store_read_done_slot),
    .i_job_done_valid(i_job_done_valid),
    .i_job_done(i_job_done),
    .i_step_fire(o_step_valid && i_step_ready),
    .i_step(o_step),
    .i_kreq_fire(o_kreq_valid && i_kreq_ready),
    .i_kreq(o_kreq),
    .i_idle(o_idle),
    .i_layers_empty(layer_count_r == 0)
);
