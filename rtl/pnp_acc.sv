// Accumulator and output transform

module pnp_acc
  import pnp_pkg::*;
  import pnp_acc_pkg::*;
(
    input  logic   i_clk,
    input  logic   i_rst_n,
    input  logic   i_p_valid,
    input  step_t  i_p_step,
    input  psums_t i_p_data,
    input  logic   i_job_valid,
    input  job_t   i_job,
    output logic   o_job_ready,
    output logic   o_drain_valid,
    output drain_t o_drain,
    input  logic   i_drain_ready,
    output logic   o_drained_valid,
    output logic   o_drained_buf,
    input  logic   i_clear,
    output logic   o_idle
);

  localparam int unsigned BUFFERS = 2;
  localparam int unsigned ROW_W = LANES * ACC_W;
  localparam int unsigned TILE_AW = $clog2(BATCH_MAX);
  localparam int unsigned ROWQ_DEPTH = 6;
  localparam int unsigned ROWQ_AW = $clog2(ROWQ_DEPTH);

  // Update pipeline
  logic [BUFFERS-1:0] step_read;
  logic [ROW_AW-1:0] step_row;
  // verilator lint_off UNUSEDSIGNAL
  // The write-or-add flag and the held buffers feed only the assertions
  logic step_add;
  logic [BUFFERS-1:0] update_hold;
  // verilator lint_on UNUSEDSIGNAL
  logic [BUFFERS-1:0] update_done;
  logic update_busy;

  // RAM ports per buffer
  logic [BUFFERS-1:0] ram_re;
  logic [BUFFERS-1:0][ROW_AW-1:0] ram_raddr;
  logic [BUFFERS-1:0][GROUPS-1:0] ram_we;
  logic [BUFFERS-1:0] meta_we;
  acc_row_t [BUFFERS-1:0] ram_rdata;
  logic [BUFFERS-1:0][META_W-1:0] meta_rdata;
  logic [ROW_AW-1:0] write_row;
  acc_row_t write_data;
  logic [META_W-1:0] write_meta;

  // Buffer and job state
  logic [BUFFERS-1:0] full_r;
  job_t jobq_r[JOBQ_DEPTH];
  logic [JOBQ_AW-1:0] jobq_wr_r;
  logic [JOBQ_AW-1:0] jobq_start_r;
  logic [JOBQ_AW-1:0] jobq_retire_r;
  logic [JOBQ_AW:0] jobq_count_r;
  logic [JOBQ_AW:0] jobq_pend_r;
  logic job_push;
  logic job_start;
  logic job_retire;
  logic start_buf;
  logic [6:0] start_tiles;
  mode_e start_mode;

  // Drain reader
  // F(4x4) reads rows t, t + 16 and t + 32 of each tile t.
  logic drain_active_r;
  logic drain_buf_r;
  logic [TILE_AW-1:0] drain_tile_r;
  logic [TILE_AW-1:0] drain_last_tile_r;
  logic [1:0] drain_round_r;
  form_e drain_form_r;
  logic [JOBQ_AW-1:0] drain_slot_r;
  form_e start_form;
  logic [ROW_AW-1:0] drain_row;
  logic drain_tile_done;
  logic drain_rd;
  logic drain_rd_last;
  logic d1_valid_r;
  logic d1_buf_r;
  logic d1_first_r;
  logic d1_last_r;
  form_e d1_form_r;
  logic [JOBQ_AW-1:0] d1_slot_r;
  logic drained_valid_r;
  logic drained_buf_r;

  // Row queue
  drow_t [ROWQ_DEPTH-1:0] rowq_r;
  logic [ROWQ_AW:0] rowq_count_r;
  logic [ROWQ_AW:0] rowq_fill;
  logic [ROWQ_DEPTH-1:0] rowq_load;
  logic [ROWQ_DEPTH-1:0] rowq_shift;
  logic rowq_push;
  logic [1:0] rowq_pop;
  drow_t rowq_in;
  drow_t rowq_head;
  logic [ROWQ_AW+1:0] rowq_claimed;
  logic head_int;
  logic head_fp;

  // Output transforms
  logic fpx_valid;
  logic fpx_pop;
  logic fpx_out_valid;
  fbeat_t fpx_beat;
  logic fpx_busy;
  logic intx_valid;
  logic intx_pop;
  logic intx_out_valid;
  acc_t [DRAIN_PX-1:0][LANES-1:0] intx_data;
  logic [OX_W-1:0] intx_x;
  logic [OY_W-1:0] intx_y;
  logic intx_quad;
  logic intx_first;
  logic intx_last;
  logic [JOBQ_AW-1:0] intx_slot;
  logic drain_fp_r;
  logic [JOBQ_AW-1:0] drain_slot;
  logic intx_busy;

  // Update rows of each step
  pnp_acc_update #(
      .BUFFERS(BUFFERS)
  ) u_update (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_p_valid(i_p_valid),
      .i_p_step(i_p_step),
      .i_p_data(i_p_data),
      .o_read(step_read),
      .o_read_row(step_row),
      .o_read_add(step_add),
      .i_rdata(ram_rdata),
      .o_hold(update_hold),
      .o_we(ram_we),
      .o_meta_we(meta_we),
      .o_write_row(write_row),
      .o_write_data(write_data),
      .o_write_meta(write_meta),
      .o_done(update_done),
      .o_busy(update_busy)
  );

  // Share the read ports
  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      ram_re[b] = 1'b0;
      ram_raddr[b] = drain_row;
      if (step_read[b]) begin
        ram_re[b] = 1'b1;
        ram_raddr[b] = step_row;
      end else if (drain_rd && drain_buf_r == 1'(b)) begin
        ram_re[b] = 1'b1;
      end
    end
  end

  // One RAM per position group
  for (genvar b = 0; b < BUFFERS; b++) begin : g_buffer
    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      pnp_ram_2p #(
          .DEPTH(ACC_ROWS),
          .WIDTH(ROW_W)
      ) u_ram (
          .i_clk(i_clk),
          .i_re(ram_re[b]),
          .i_raddr(ram_raddr[b]),
          .o_rdata(ram_rdata[b][g]),
          .i_we(ram_we[b][g]),
          .i_waddr(write_row),
          .i_wdata(write_data[g])
      );
    end

    pnp_ram_2p #(
        .DEPTH(ACC_ROWS),
        .WIDTH(META_W)
    ) u_meta (
        .i_clk(i_clk),
        .i_re(ram_re[b]),
        .i_raddr(ram_raddr[b]),
        .o_rdata(meta_rdata[b]),
        .i_we(meta_we[b]),
        .i_waddr(write_row),
        .i_wdata(write_meta)
    );
  end

  // Queue the drain jobs
  assign o_job_ready = jobq_count_r < (JOBQ_AW + 1)'(JOBQ_DEPTH);
  assign job_push = i_job_valid & o_job_ready;
  assign start_buf = jobq_r[jobq_start_r].buffer;
  assign start_tiles = jobq_r[jobq_start_r].tiles;
  assign start_mode = jobq_r[jobq_start_r].mode;
  assign job_start = ~drain_active_r & (jobq_pend_r != '0) & full_r[start_buf];
  assign job_retire = o_drain_valid & i_drain_ready & o_drain.last;

  always_ff @(posedge i_clk) begin
    if (job_push) begin
      jobq_r[jobq_wr_r] <= i_job;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      jobq_wr_r <= '0;
      jobq_start_r <= '0;
      jobq_retire_r <= '0;
      jobq_count_r <= '0;
      jobq_pend_r <= '0;
    end else if (i_clear) begin
      jobq_wr_r <= '0;
      jobq_start_r <= '0;
      jobq_retire_r <= '0;
      jobq_count_r <= '0;
      jobq_pend_r <= '0;
    end else begin
      if (job_push) begin
        jobq_wr_r <= jobq_wr_r + 1'b1;
      end
      if (job_start) begin
        jobq_start_r <= jobq_start_r + 1'b1;
      end
      if (job_retire) begin
        jobq_retire_r <= jobq_retire_r + 1'b1;
      end
      jobq_count_r <= jobq_count_r + (JOBQ_AW + 1)'(job_push) - (JOBQ_AW + 1)'(job_retire);
      jobq_pend_r  <= jobq_pend_r + (JOBQ_AW + 1)'(job_push) - (JOBQ_AW + 1)'(job_start);
    end
  end

  // Mark buffers complete
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r <= '0;
    end else if (i_clear) begin
      full_r <= '0;
    end else begin
      for (int b = 0; b < BUFFERS; b++) begin
        if (update_done[b]) begin
          full_r[b] <= 1'b1;
        end else if (drain_rd_last && drain_buf_r == 1'(b)) begin
          full_r[b] <= 1'b0;
        end
      end
    end
  end

  // Read rows into the queue
  assign rowq_claimed = (ROWQ_AW + 2)'(rowq_count_r) + (ROWQ_AW + 2)'(d1_valid_r);
  assign drain_rd = drain_active_r & (rowq_claimed < (ROWQ_AW + 2)'(ROWQ_DEPTH));
  assign drain_tile_done = (drain_form_r != FORM_FP_F4) || (drain_round_r == 2'd2);
  assign drain_rd_last = drain_rd & drain_tile_done & (drain_tile_r == drain_last_tile_r);
  assign drain_row = ROW_AW'(drain_tile_r) + ROW_AW'(drain_round_r) * ROW_AW'(ROUND_ROWS);

  always_comb begin
    if (!jobq_r[jobq_start_r].fp16) begin
      if (start_mode != MODE_WINO2) begin
        start_form = FORM_LINE;
      end else if (jobq_r[jobq_start_r].stride2) begin
        start_form = FORM_S2;
      end else if (jobq_r[jobq_start_r].sparse) begin
        start_form = FORM_SPARSE;
      end else begin
        start_form = FORM_QUAD;
      end
    end else if (start_mode == MODE_WINO4) begin
      start_form = FORM_FP_F4;
    end else if (start_mode == MODE_WINO2 && jobq_r[jobq_start_r].stride2) begin
      start_form = FORM_FP_S2;
    end else if (start_mode == MODE_WINO2) begin
      start_form = FORM_FP_F2;
    end else begin
      start_form = FORM_FP_LINE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_active_r <= 1'b0;
      d1_valid_r <= 1'b0;
      drained_valid_r <= 1'b0;
    end else if (i_clear) begin
      drain_active_r <= 1'b0;
      d1_valid_r <= 1'b0;
      drained_valid_r <= 1'b0;
    end else begin
      if (job_start) begin
        drain_active_r <= 1'b1;
      end else if (drain_rd_last) begin
        drain_active_r <= 1'b0;
      end
      d1_valid_r <= drain_rd;
      drained_valid_r <= drain_rd_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_start) begin
      drain_buf_r <= start_buf;
      drain_tile_r <= '0;
      drain_round_r <= '0;
      drain_last_tile_r <= TILE_AW'(start_tiles - 7'd1);
      drain_form_r <= start_form;
      drain_slot_r <= jobq_start_r;
    end else if (drain_rd) begin
      if (drain_tile_done) begin
        drain_tile_r  <= drain_tile_r + 1'b1;
        drain_round_r <= '0;
      end else begin
        drain_round_r <= drain_round_r + 1'b1;
      end
    end
    if (drain_rd) begin
      d1_buf_r   <= drain_buf_r;
      d1_first_r <= (drain_tile_r == '0) && (drain_round_r == '0);
      d1_last_r  <= drain_rd_last;
      d1_form_r  <= drain_form_r;
      d1_slot_r  <= drain_slot_r;
    end
    if (drain_rd_last) begin
      drained_buf_r <= drain_buf_r;
    end
  end

  assign o_drained_valid = drained_valid_r;
  assign o_drained_buf   = drained_buf_r;

  // Capture read rows
  always_comb begin
    rowq_in.data = ram_rdata[d1_buf_r];
    {rowq_in.ox, rowq_in.oy} = meta_rdata[d1_buf_r];
    rowq_in.form = d1_form_r;
    rowq_in.first = d1_first_r;
    rowq_in.last = d1_last_r;
    rowq_in.slot = d1_slot_r;
  end

  // Shift the queue on a pop
  // A shifting queue keeps a read multiplexer off the output transform adders, which
  // are the drain's long path.
  assign rowq_push = d1_valid_r;
  assign rowq_head = rowq_r[0];
  assign rowq_fill = rowq_count_r - (ROWQ_AW + 1)'(rowq_pop);
  assign rowq_pop  = fpx_pop ? ((rowq_head.form == FORM_FP_F4) ? 2'd3 : 2'd1) : 2'(intx_pop);

  always_comb begin
    for (int e = 0; e < ROWQ_DEPTH; e++) begin
      rowq_load[e] = rowq_push & (rowq_fill == (ROWQ_AW + 1)'(e));
      rowq_shift[e] = (rowq_pop != '0) & ((ROWQ_AW + 1)'(e) + (ROWQ_AW + 1)'(rowq_pop) < rowq_count_r);
    end
  end

  // Shift by one row, or three for F(4x4)
  // Source indices wrap only to stay in range, and those entries never shift.
  for (genvar e = 0; e < ROWQ_DEPTH; e++) begin : g_rowq
    always_ff @(posedge i_clk) begin
      if (rowq_load[e]) begin
        rowq_r[e] <= rowq_in;
      end else if (rowq_shift[e]) begin
        rowq_r[e] <= (rowq_pop == 2'd3) ? rowq_r[(e+3)%ROWQ_DEPTH] : rowq_r[(e+1)%ROWQ_DEPTH];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rowq_count_r <= '0;
    end else if (i_clear) begin
      rowq_count_r <= '0;
    end else begin
      rowq_count_r <= rowq_count_r + (ROWQ_AW + 1)'(rowq_push) - (ROWQ_AW + 1)'(rowq_pop);
    end
  end

  // Route the head row by format
  // One transform drains before the other starts.
  assign head_int = (rowq_count_r != '0) &&
      (rowq_head.form inside {FORM_LINE, FORM_QUAD, FORM_S2, FORM_SPARSE});
  assign head_fp = (rowq_count_r != '0) && !head_int;
  assign fpx_valid = head_fp & ~intx_busy &
      ((rowq_head.form != FORM_FP_F4) || (rowq_count_r >= (ROWQ_AW + 1)'(3)));
  assign intx_valid = head_int & ~fpx_busy;

  pnp_acc_fpx u_fpx (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_valid(fpx_valid),
      .i_rows (rowq_r[2:0]),
      .o_pop  (fpx_pop),
      .o_valid(fpx_out_valid),
      .o_beat (fpx_beat),
      .i_ready(i_drain_ready),
      .o_busy (fpx_busy)
  );

  pnp_acc_intx u_intx (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_valid(intx_valid),
      .i_head (rowq_head),
      .o_pop  (intx_pop),
      .o_valid(intx_out_valid),
      .o_data (intx_data),
      .o_x    (intx_x),
      .o_y    (intx_y),
      .o_quad (intx_quad),
      .o_first(intx_first),
      .o_last (intx_last),
      .o_slot (intx_slot),
      .i_ready(i_drain_ready),
      .o_busy (intx_busy)
  );

  // Steer the drain source from its own register, because the output valids fan out
  // too late to steer every bit. A transform takes rows only while the other is empty,
  // so the last one offered rows owns the output.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_fp_r <= 1'b0;
    end else if (i_clear) begin
      drain_fp_r <= 1'b0;
    end else if (fpx_valid) begin
      drain_fp_r <= 1'b1;
    end else if (intx_valid) begin
      drain_fp_r <= 1'b0;
    end
  end

  // Drain beats
  // An FP16 beat carries one pixel in data[0].
  assign o_drain_valid = intx_out_valid | fpx_out_valid;
  assign drain_slot = drain_fp_r ? fpx_beat.slot : intx_slot;

  always_comb begin
    o_drain.data = intx_data;
    o_drain.x = intx_x;
    o_drain.y = intx_y;
    o_drain.quad = intx_quad;
    o_drain.first = intx_first;
    o_drain.last = intx_last;
    o_drain.job = jobq_r[drain_slot];
    if (drain_fp_r) begin
      o_drain.data = '0;
      for (int l = 0; l < LANES; l++) begin
        o_drain.data[0][l] = ACC_W'(fpx_beat.data[l]);
      end
      o_drain.x = fpx_beat.x;
      o_drain.y = fpx_beat.y;
      o_drain.quad = 1'b0;
      o_drain.first = fpx_beat.first;
      o_drain.last = fpx_beat.last;
    end
  end

  // Leave queued jobs of unfinished accumulations, and completed buffers without a job,
  // out of busy, so that an abort can reach idle and clear them.
  assign o_idle = ~update_busy & ~job_start & ~drain_active_r & ~d1_valid_r &
      (rowq_count_r == '0) & ~intx_busy & ~fpx_busy;

`ifndef SYNTHESIS
  logic last_job_known_r;
  logic last_job_buf_r;
  logic [BUFFERS-1:0][ACC_ROWS-1:0] written_r;
  logic step_row_written;

  // Track order and written rows
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      last_job_known_r <= 1'b0;
      last_job_buf_r   <= 1'b0;
      written_r        <= '0;
    end else begin
      if (job_push) begin
        last_job_known_r <= 1'b1;
        last_job_buf_r   <= i_job.buffer;
      end
      for (int b = 0; b < BUFFERS; b++) begin
        if (drain_rd_last && drain_buf_r == 1'(b)) begin
          written_r[b] <= '0;
        end
        if (step_read[b] && !step_add) begin
          written_r[b][step_row] <= 1'b1;
        end
      end
    end
  end

  // Check reads of written rows
  always_comb begin
    step_row_written = 1'b1;
    for (int b = 0; b < BUFFERS; b++) begin
      if (step_read[b] && !written_r[b][step_row]) begin
        step_row_written = 1'b0;
      end
    end
  end

  property p_add_written;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    step_read != '0 && step_add |-> step_row_written;
  endproperty
  a_add_written :
  assert property (p_add_written);

  property p_drain_written;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    drain_rd |-> written_r[drain_buf_r][drain_row];
  endproperty
  a_drain_written :
  assert property (p_drain_written);

  // Check no read during a hold
  property p_old_row_held;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) (update_hold & ram_re) == '0;
  endproperty
  a_old_row_held :
  assert property (p_old_row_held);

  // Check steps avoid full buffers
  property p_step_into_free_buffer;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    (step_read & full_r) == '0 &&
      !(drain_active_r && step_read[drain_buf_r]);
  endproperty
  a_step_into_free_buffer :
  assert property (p_step_into_free_buffer);

  property p_one_reader;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) drain_rd |-> !step_read[drain_buf_r];
  endproperty
  a_one_reader :
  assert property (p_one_reader);

  // Check buffers alternate
  property p_job_order;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    job_push && last_job_known_r |-> i_job.buffer != last_job_buf_r;
  endproperty
  a_job_order :
  assert property (p_job_order);

  // Check job tile counts
  property p_job_tiles;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    job_push |-> i_job.tiles != '0 && i_job.tiles <= 7'(ACC_ROWS) &&
      (i_job.mode != MODE_WINO4 ||
       i_job.fp16 && !i_job.stride2 && i_job.tiles <= 7'(ROUND_ROWS));
  endproperty
  a_job_tiles :
  assert property (p_job_tiles);

  // Check the drain handshake
  property p_drain_hold;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_drain_valid && !i_drain_ready |=> o_drain_valid && $stable(
        o_drain
    );
  endproperty
  a_drain_hold :
  assert property (p_drain_hold);

  property p_one_transform;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) !(intx_out_valid && fpx_out_valid);
  endproperty
  a_one_transform :
  assert property (p_one_transform);

  property p_rowq_bound;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    rowq_push |-> rowq_count_r < (ROWQ_AW + 1)'(ROWQ_DEPTH) || rowq_pop != '0;
  endproperty
  a_rowq_bound :
  assert property (p_rowq_bound);

  property p_rowq_pop_nonempty;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    rowq_pop != '0 |-> rowq_count_r >= (ROWQ_AW + 1)'(rowq_pop);
  endproperty
  a_rowq_pop_nonempty :
  assert property (p_rowq_pop_nonempty);

  property p_drained_pulse;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) o_drained_valid |=> !o_drained_valid;
  endproperty
  a_drained_pulse :
  assert property (p_drained_pulse);

  property p_clear_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_clear |-> o_idle && !i_p_valid;
  endproperty
  a_clear_when_idle :
  assert property (p_clear_when_idle);

  property p_drain_source;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    (fpx_out_valid |-> drain_fp_r) and (intx_out_valid |-> !drain_fp_r);
  endproperty
  a_drain_source :
  assert property (p_drain_source);
`endif

endmodule
