// Accumulator and output transform

module pnp_acc
  import pnp_pkg::*;
  import pnp_fp_pkg::*;
  import pnp_acc_pkg::*;
(
    input  logic   i_clk,
    input  logic   i_rst_n,
    input  logic   i_p_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The step also carries the window fields of the input transform
    input  step_t  i_p_step,
    // verilator lint_on UNUSEDSIGNAL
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
  localparam int unsigned ROW_AW = $clog2(ACC_ROWS);
  localparam int unsigned ROW_W = LANES * ACC_W;
  localparam int unsigned META_W = OX_W + OY_W;
  localparam int unsigned TILE_AW = $clog2(BATCH_MAX);
  localparam int unsigned ROWQ_DEPTH = 6;
  localparam int unsigned ROWQ_AW = $clog2(ROWQ_DEPTH);
  localparam int unsigned BEATS_PER_ROW = GROUPS / DRAIN_PX;
  localparam int unsigned BEAT_AW = $clog2(BEATS_PER_ROW);

  localparam int unsigned XF_W = ACC_W + 2;
  typedef logic signed [XF_W-1:0] xf_t;
  typedef xf_t [2*DRAIN_PX-1:0][LANES-1:0] xf_row_t;

  // Step fields kept through the update
  typedef struct packed {
    logic fp16;
    logic buffer;
    logic [ROW_AW-1:0] row;
    logic acc_last;
    logic [OX_W-1:0] ox;
    logic [OY_W-1:0] oy;
  } upd_t;

  // FP32 updates: a quarter of the row a cycle through shared adders
  localparam int unsigned QUARTERS = FP_STEP_CYCLES;
  localparam int unsigned QUARTER_GROUPS = GROUPS / QUARTERS;
  typedef logic [QUARTER_GROUPS-1:0][LANES-1:0][31:0] fp_quarter_t;

  // Step pipeline: read, capture, add, write (INT8 writes in t3). FP32 quarter q
  // enters the adders in t1 + q and is written in t4 + q.
  logic step_work;
  upd_t t0_step;
  logic t1_valid_r;
  logic t1_work_r;
  upd_t t1_step_r;
  psums_t t1_psum_r;
  logic [BUFFERS-1:0] t1_take_r;
  logic t2_valid_r;
  logic t2_work_r;
  upd_t t2_step_r;
  psums_t t2_psum_r;
  acc_row_t t2_old_r;
  logic t3_valid_r;
  logic t3_work_r;
  upd_t t3_step_r;
  acc_row_t t3_sum_r;
  // verilator lint_off UNUSEDSIGNAL
  // Only FP16 steps reach t4
  upd_t t4_step_r;
  // verilator lint_on UNUSEDSIGNAL
  acc_row_t t2_sum;
  acc_row_t t1_old;
  logic [QUARTERS-1:0] add_work_r;
  logic [QUARTERS-1:0][BUFFERS-1:0] add_take_r;
  logic [QUARTERS-1:0] add_fresh_r;
  logic [QUARTERS-1:0] write_valid_r;
  logic [QUARTERS-1:0] write_work_r;
  fp_quarter_t add_old;
  fp_quarter_t add_psum;
  fp_quarter_t fp_sum;
  logic int_write;
  logic fp_write;
  logic write_buffer;
  logic [ROW_AW-1:0] write_row;
  acc_row_t write_data;
  logic [META_W-1:0] write_meta;

  // RAM ports per buffer
  logic [BUFFERS-1:0] ram_re;
  logic [BUFFERS-1:0][ROW_AW-1:0] ram_raddr;
  logic [BUFFERS-1:0][GROUPS-1:0] ram_we;
  logic [BUFFERS-1:0] meta_we;
  acc_row_t ram_rdata[BUFFERS];
  logic [BUFFERS-1:0][META_W-1:0] meta_rdata;

  // Completed buffers and the job queue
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

  // Drain reader; F(4x4) reads rows t, t + 16 and t + 32 of each tile t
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

  // Row queue between the RAM and the output transform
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

  // FP32 output transform
  logic fpx_valid;
  logic fpx_pop;
  logic fpx_out_valid;
  fbeat_t fpx_beat;
  logic fpx_busy;
  logic int_pop;

  // Output transform stages
  logic [BEAT_AW-1:0] beat_r;
  logic x1_valid_r;
  xf_row_t x1_data_r;
  logic [OX_W-1:0] x1_x_r;
  logic [OY_W-1:0] x1_y_r;
  logic x1_quad_r;
  logic x1_first_r;
  logic x1_last_r;
  logic [JOBQ_AW-1:0] x1_slot_r;
  logic x1_load;
  logic x1_ready;
  xf_row_t x1_data;
  logic x2_valid_r;
  acc_t [DRAIN_PX-1:0][LANES-1:0] x2_data_r;
  logic [OX_W-1:0] x2_x_r;
  logic [OY_W-1:0] x2_y_r;
  logic x2_quad_r;
  logic x2_first_r;
  logic x2_last_r;
  logic [JOBQ_AW-1:0] x2_slot_r;
  logic x2_load;
  logic x2_ready;
  acc_t [DRAIN_PX-1:0][LANES-1:0] x2_data;

  // Accept steps that update the RAM
  assign step_work = i_p_valid & ~i_p_step.idle;

  always_comb begin
    t0_step.fp16 = i_p_step.fp16;
    t0_step.buffer = i_p_step.buffer;
    t0_step.row = i_p_step.row;
    t0_step.acc_last = i_p_step.acc_last;
    t0_step.ox = i_p_step.ox;
    t0_step.oy = i_p_step.oy;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t1_valid_r <= 1'b0;
      t1_work_r  <= 1'b0;
      t2_valid_r <= 1'b0;
      t2_work_r  <= 1'b0;
      t3_valid_r <= 1'b0;
      t3_work_r  <= 1'b0;
    end else if (i_clear) begin
      t1_valid_r <= 1'b0;
      t1_work_r  <= 1'b0;
      t2_valid_r <= 1'b0;
      t2_work_r  <= 1'b0;
      t3_valid_r <= 1'b0;
      t3_work_r  <= 1'b0;
    end else begin
      t1_valid_r <= i_p_valid;
      t1_work_r  <= step_work;
      t2_valid_r <= t1_valid_r;
      t2_work_r  <= t1_work_r;
      t3_valid_r <= t2_valid_r;
      t3_work_r  <= t2_work_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_p_valid) begin
      t1_step_r <= t0_step;
    end
    if (step_work) begin
      for (int b = 0; b < BUFFERS; b++) begin
        t1_take_r[b] <= i_p_step.add & (i_p_step.buffer == 1'(b));
      end
      t1_psum_r <= i_p_data;
    end
    if (t1_valid_r) begin
      t2_step_r <= t1_step_r;
    end
    if (t1_work_r && !t1_step_r.fp16) begin
      t2_psum_r <= t1_psum_r;
      t2_old_r  <= t1_old;
    end
    if (t2_valid_r) begin
      t3_step_r <= t2_step_r;
    end
    if (t2_work_r && !t2_step_r.fp16) begin
      t3_sum_r <= t2_sum;
    end
    if (t3_valid_r && t3_step_r.fp16) begin
      t4_step_r <= t3_step_r;
    end
  end

  // Replace the old row of a writing INT8 step by zero
  always_comb begin
    t1_old = '0;
    for (int b = 0; b < BUFFERS; b++) begin
      if (t1_take_r[b]) begin
        t1_old = ram_rdata[b];
      end
    end
  end

  // Add the sign-extended sums
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int l = 0; l < LANES; l++) begin
        t2_sum[g][l] = t2_old_r[g][l] + ACC_W'(t2_psum_r[g][l]);
      end
    end
  end

  // Decode the quarter and the write-or-add choice into one-hot selects
  // The selects come from registers, so each adder input is a plain AND-OR of
  // the read data. The read data holds from t1 to t4 because no other read
  // reaches a buffer while it takes steps, and the next FP16 step reads no
  // earlier than t4.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      add_work_r <= '0;
      add_take_r <= '0;
      add_fresh_r <= '0;
      write_valid_r <= '0;
      write_work_r <= '0;
    end else if (i_clear) begin
      add_work_r <= '0;
      add_take_r <= '0;
      add_fresh_r <= '0;
      write_valid_r <= '0;
      write_work_r <= '0;
    end else begin
      add_work_r <= {add_work_r[QUARTERS-2:0], step_work & i_p_step.fp16};
      write_valid_r <= {write_valid_r[QUARTERS-2:0], t3_valid_r & t3_step_r.fp16};
      write_work_r <= {write_work_r[QUARTERS-2:0], t3_work_r & t3_step_r.fp16};
      for (int b = 0; b < BUFFERS; b++) begin
        add_take_r[0][b] <= step_work & i_p_step.fp16 & i_p_step.add & (i_p_step.buffer == 1'(b));
      end
      add_fresh_r[0] <= step_work & i_p_step.fp16 & ~i_p_step.add;
      for (int q = 1; q < QUARTERS; q++) begin
        add_take_r[q]  <= add_take_r[q-1];
        add_fresh_r[q] <= add_fresh_r[q-1];
      end
    end
  end

  // Select the quarter of the old row and of the sums
  // A writing step adds its sums to -0, the identity of the IEEE addition, so
  // a -0 sum is kept and every update is rounded once.
  always_comb begin
    for (int k = 0; k < QUARTER_GROUPS; k++) begin
      for (int l = 0; l < LANES; l++) begin
        add_old[k][l]  = '0;
        add_psum[k][l] = '0;
        for (int q = 0; q < QUARTERS; q++) begin
          add_old[k][l][31] = add_old[k][l][31] | add_fresh_r[q];
          for (int b = 0; b < BUFFERS; b++) begin
            add_old[k][l] = add_old[k][l] |
                ({32{add_take_r[q][b]}} & ram_rdata[b][QUARTER_GROUPS*q+k][l][31:0]);
          end
          add_psum[k][l] = add_psum[k][l] |
              ({32{add_work_r[q]}} & t1_psum_r[QUARTER_GROUPS*q+k][l]);
        end
      end
    end
  end

  // Add in FP32, one rounding per update
  for (genvar k = 0; k < QUARTER_GROUPS; k++) begin : g_fp_group
    for (genvar l = 0; l < LANES; l++) begin : g_fp_lane
      pnp_fp_add u_add (
          .i_clk(i_clk),
          .i_en (1'b1),
          .i_a  (add_old[k][l]),
          .i_b  (add_psum[k][l]),
          .o_sum(fp_sum[k][l])
      );
    end
  end

  // Write INT8 rows in t3 and each FP32 quarter as it leaves the adders
  // The t4 step register holds an FP16 step through its four writes, because
  // the next FP16 step reaches t3 no earlier than the last of them.
  assign int_write = t3_work_r & ~t3_step_r.fp16;
  assign fp_write  = write_work_r != '0;

  always_comb begin
    write_buffer = t3_step_r.buffer;
    write_row = t3_step_r.row;
    write_meta = {t3_step_r.ox, t3_step_r.oy};
    write_data = t3_sum_r;
    if (fp_write) begin
      write_buffer = t4_step_r.buffer;
      write_row = t4_step_r.row;
      write_meta = {t4_step_r.ox, t4_step_r.oy};
      for (int g = 0; g < GROUPS; g++) begin
        for (int l = 0; l < LANES; l++) begin
          write_data[g][l] = ACC_W'(fp_sum[g%QUARTER_GROUPS][l]);
        end
      end
    end
  end

  // Share each buffer's read port between steps and the drain
  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      ram_re[b] = 1'b0;
      ram_raddr[b] = drain_row;
      meta_we[b] = (int_write | write_work_r[0]) & (write_buffer == 1'(b));
      for (int g = 0; g < GROUPS; g++) begin
        ram_we[b][g] = (int_write | write_work_r[g/QUARTER_GROUPS]) & (write_buffer == 1'(b));
      end
      if (step_work && i_p_step.buffer == 1'(b)) begin
        ram_re[b] = 1'b1;
        ram_raddr[b] = i_p_step.row;
      end else if (drain_rd && drain_buf_r == 1'(b)) begin
        ram_re[b] = 1'b1;
      end
    end
  end

  // Accumulator buffers, one RAM per position group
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

  // Mark a buffer complete once its last step is written
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r <= '0;
    end else if (i_clear) begin
      full_r <= '0;
    end else begin
      for (int b = 0; b < BUFFERS; b++) begin
        if (t3_valid_r && t3_step_r.acc_last && !t3_step_r.fp16 && t3_step_r.buffer == 1'(b) ||
            write_valid_r[QUARTERS-1] && t4_step_r.acc_last && t4_step_r.buffer == 1'(b)) begin
          full_r[b] <= 1'b1;
        end else if (drain_rd_last && drain_buf_r == 1'(b)) begin
          full_r[b] <= 1'b0;
        end
      end
    end
  end

  // Read one row a cycle while the row queue has room for it
  assign rowq_claimed = (ROWQ_AW + 2)'(rowq_count_r) + (ROWQ_AW + 2)'(d1_valid_r);
  assign drain_rd = drain_active_r & (rowq_claimed < (ROWQ_AW + 2)'(ROWQ_DEPTH));
  assign drain_tile_done = (drain_form_r != FORM_FP_F4) || (drain_round_r == 2'd2);
  assign drain_rd_last = drain_rd & drain_tile_done & (drain_tile_r == drain_last_tile_r);
  assign drain_row = ROW_AW'(drain_tile_r) + ROW_AW'(drain_round_r) * ROW_AW'(ROUND_ROWS);

  always_comb begin
    if (!jobq_r[jobq_start_r].fp16) begin
      start_form = (start_mode == MODE_WINO2) ? FORM_QUAD : FORM_LINE;
    end else if (start_mode == MODE_WINO4) begin
      start_form = FORM_FP_F4;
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

  // Capture the row as it leaves the RAM
  always_comb begin
    rowq_in.data = ram_rdata[d1_buf_r];
    {rowq_in.ox, rowq_in.oy} = meta_rdata[d1_buf_r];
    rowq_in.form = d1_form_r;
    rowq_in.first = d1_first_r;
    rowq_in.last = d1_last_r;
    rowq_in.slot = d1_slot_r;
  end

  // Keep the head in entry 0 and shift on a pop
  // A shifting queue leaves no read multiplexer in front of the output
  // transform adders, which are the long path of the drain.
  assign rowq_push = d1_valid_r;
  assign rowq_head = rowq_r[0];
  assign rowq_fill = rowq_count_r - (ROWQ_AW + 1)'(rowq_pop);
  assign rowq_pop  = fpx_pop ? ((rowq_head.form == FORM_FP_F4) ? 2'd3 : 2'd1) : 2'(int_pop);

  always_comb begin
    for (int e = 0; e < ROWQ_DEPTH; e++) begin
      rowq_load[e] = rowq_push & (rowq_fill == (ROWQ_AW + 1)'(e));
      rowq_shift[e] = (rowq_pop != '0) & ((ROWQ_AW + 1)'(e) + (ROWQ_AW + 1)'(rowq_pop) < rowq_count_r);
    end
  end

  // A pop moves the queue by one row, or by the three rows of an F(4x4) tile.
  // Source indices wrap only to stay in range; those entries never shift.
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

  // Route the head row by format; one transform drains before the other starts
  assign head_int = (rowq_count_r != '0) && (rowq_head.form inside {FORM_LINE, FORM_QUAD});
  assign head_fp = (rowq_count_r != '0) && !head_int;
  assign fpx_valid = head_fp & ~x1_valid_r & ~x2_valid_r &
      ((rowq_head.form != FORM_FP_F4) || (rowq_count_r >= (ROWQ_AW + 1)'(3)));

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

  // Stage one: pick a row beat, or the column pass of A^T M A
  assign x2_ready = ~x2_valid_r | i_drain_ready;
  assign x1_ready = ~x1_valid_r | x2_ready;
  assign x1_load = head_int & ~fpx_busy & x1_ready;
  assign int_pop  = x1_load & ((rowq_head.form == FORM_QUAD) | (beat_r == BEAT_AW'(BEATS_PER_ROW - 1)));

  always_comb begin
    x1_data = '0;
    if (rowq_head.form == FORM_QUAD) begin
      for (int c = 0; c < 4; c++) begin
        for (int l = 0; l < LANES; l++) begin
          x1_data[c][l] = XF_W'(rowq_head.data[c][l]) + XF_W'(rowq_head.data[4+c][l])
              + XF_W'(rowq_head.data[8+c][l]);
          x1_data[4+c][l] = XF_W'(rowq_head.data[4+c][l]) - XF_W'(rowq_head.data[8+c][l])
              - XF_W'(rowq_head.data[12+c][l]);
        end
      end
    end else begin
      for (int p = 0; p < DRAIN_PX; p++) begin
        for (int l = 0; l < LANES; l++) begin
          x1_data[p][l] = XF_W'(rowq_head.data[DRAIN_PX*beat_r+p][l]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
      x1_valid_r <= 1'b0;
    end else if (i_clear) begin
      beat_r <= '0;
      x1_valid_r <= 1'b0;
    end else begin
      if (x1_load && rowq_head.form != FORM_QUAD) begin
        beat_r <= beat_r + 1'b1;
      end
      if (x1_ready) begin
        x1_valid_r <= x1_load;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (x1_load) begin
      x1_data_r <= x1_data;
      x1_x_r <= rowq_head.ox + OX_W'((rowq_head.form == FORM_QUAD) ? 0 : DRAIN_PX * beat_r);
      x1_y_r <= rowq_head.oy;
      x1_quad_r <= rowq_head.form == FORM_QUAD;
      x1_first_r <= rowq_head.first & ((rowq_head.form == FORM_QUAD) | (beat_r == '0));
      x1_last_r <= rowq_head.last & int_pop;
      x1_slot_r <= rowq_head.slot;
    end
  end

  // Stage two: the row pass of A^T M A, then the exact division by 4
  always_comb begin
    logic signed [XF_W-1:0] y;
    for (int r = 0; r < 2; r++) begin
      for (int l = 0; l < LANES; l++) begin
        y = x1_data_r[4*r][l] + x1_data_r[4*r+1][l] + x1_data_r[4*r+2][l];
        x2_data[2*r][l] = ACC_W'(y >>> 2);
        y = x1_data_r[4*r+1][l] - x1_data_r[4*r+2][l] - x1_data_r[4*r+3][l];
        x2_data[2*r+1][l] = ACC_W'(y >>> 2);
      end
    end
    if (!x1_quad_r) begin
      for (int p = 0; p < DRAIN_PX; p++) begin
        for (int l = 0; l < LANES; l++) begin
          x2_data[p][l] = ACC_W'(x1_data_r[p][l]);
        end
      end
    end
  end

  assign x2_load = x1_valid_r & x2_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x2_valid_r <= 1'b0;
    end else if (i_clear) begin
      x2_valid_r <= 1'b0;
    end else if (x2_ready) begin
      x2_valid_r <= x1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (x2_load) begin
      x2_data_r <= x2_data;
      x2_x_r <= x1_x_r;
      x2_y_r <= x1_y_r;
      x2_quad_r <= x1_quad_r;
      x2_first_r <= x1_first_r;
      x2_last_r <= x1_last_r;
      x2_slot_r <= x1_slot_r;
    end
  end

  // Drain beats; an FP16 beat carries one pixel in data[0]
  assign o_drain_valid = x2_valid_r | fpx_out_valid;

  always_comb begin
    o_drain.data = x2_data_r;
    o_drain.x = x2_x_r;
    o_drain.y = x2_y_r;
    o_drain.quad = x2_quad_r;
    o_drain.first = x2_first_r;
    o_drain.last = x2_last_r;
    o_drain.job = jobq_r[x2_slot_r];
    if (fpx_out_valid) begin
      o_drain.data = '0;
      for (int l = 0; l < LANES; l++) begin
        o_drain.data[0][l] = ACC_W'(fpx_beat.data[l]);
      end
      o_drain.x = fpx_beat.x;
      o_drain.y = fpx_beat.y;
      o_drain.quad = 1'b0;
      o_drain.first = fpx_beat.first;
      o_drain.last = fpx_beat.last;
      o_drain.job = jobq_r[fpx_beat.slot];
    end
  end

  // Queued jobs of unfinished accumulations and completed buffers without a
  // job do not count as busy, so an abort can reach idle and clear them.
  assign o_idle = ~t1_valid_r & ~t2_valid_r & ~t3_valid_r & (write_valid_r == '0) & ~job_start
      & ~drain_active_r & ~d1_valid_r & (rowq_count_r == '0) & ~x1_valid_r & ~x2_valid_r & ~fpx_busy;

`ifndef SYNTHESIS
  logic last_job_known_r;
  logic last_job_buf_r;
  logic last_acc_known_r;
  logic last_acc_buf_r;
  logic [BUFFERS-1:0][ACC_ROWS-1:0] written_r;
  logic pipe_int;
  logic pipe_fp;

  // Track buffer order and written rows for the assertions
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      last_job_known_r <= 1'b0;
      last_job_buf_r   <= 1'b0;
      last_acc_known_r <= 1'b0;
      last_acc_buf_r   <= 1'b0;
      written_r        <= '0;
    end else begin
      if (job_push) begin
        last_job_known_r <= 1'b1;
        last_job_buf_r   <= i_job.buffer;
      end
      if (i_p_valid && i_p_step.acc_last) begin
        last_acc_known_r <= 1'b1;
        last_acc_buf_r   <= i_p_step.buffer;
      end
      if (drain_rd_last) begin
        written_r[drain_buf_r] <= '0;
      end
      if (step_work && !i_p_step.add) begin
        written_r[i_p_step.buffer][i_p_step.row] <= 1'b1;
      end
    end
  end

  // No step reads a row whose update is still in flight
  property p_row_hazard;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    step_work |->
      !(t1_work_r && t1_step_r.buffer == i_p_step.buffer && t1_step_r.row == i_p_step.row) &&
      !(t2_work_r && t2_step_r.buffer == i_p_step.buffer && t2_step_r.row == i_p_step.row) &&
      !(t3_work_r && t3_step_r.buffer == i_p_step.buffer && t3_step_r.row == i_p_step.row) &&
      !(write_work_r != '0 && t4_step_r.buffer == i_p_step.buffer &&
        t4_step_r.row == i_p_step.row);
  endproperty
  a_row_hazard :
  assert property (p_row_hazard);

  // Only rows written since the buffer's last drain are added to or drained
  property p_add_written;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    step_work && i_p_step.add |-> written_r[i_p_step.buffer][i_p_step.row];
  endproperty
  a_add_written :
  assert property (p_add_written);

  property p_drain_written;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    drain_rd |-> written_r[drain_buf_r][drain_row];
  endproperty
  a_drain_written :
  assert property (p_drain_written);

  // INT8 and FP16 steps never share the update pipeline, which an FP16 step
  // holds until its last quarter is written
  assign pipe_int = (t1_valid_r & ~t1_step_r.fp16) | (t2_valid_r & ~t2_step_r.fp16) |
      (t3_valid_r & ~t3_step_r.fp16);
  assign pipe_fp = (t1_valid_r & t1_step_r.fp16) | (t2_valid_r & t2_step_r.fp16) |
      (t3_valid_r & t3_step_r.fp16) | (write_valid_r != '0);

  property p_one_format;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) !(pipe_int && pipe_fp);
  endproperty
  a_one_format :
  assert property (p_one_format);

  // The adders see one quarter a cycle, and the old row holds until the last
  property p_one_quarter;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) $onehot0(
        add_work_r
    ) && $onehot0(
        write_work_r
    ) && !(int_write && fp_write);
  endproperty
  a_one_quarter :
  assert property (p_one_quarter);

  property p_old_row_held;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    (add_work_r[QUARTERS-2:0] != '0) |-> !ram_re[add_work_r[0] ? t1_step_r.buffer :
        (add_work_r[1] ? t2_step_r.buffer : t3_step_r.buffer)];
  endproperty
  a_old_row_held :
  assert property (p_old_row_held);

  // Quarter q leaves the adders in t4 + q
  initial begin
    assert (FP_ADD_LAT == 3 && GROUPS % QUARTERS == 0)
    else $error("pnp_acc: the FP32 update expects a three-cycle adder and whole quarters");
  end

  // FP16 steps arrive at most one per FP_STEP_CYCLES cycles
  property p_fp_step_rate;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_p_valid && i_p_step.fp16 |=> !i_p_valid [* FP_STEP_CYCLES - 1];
  endproperty
  a_fp_step_rate :
  assert property (p_fp_step_rate);

  // Steps never reach a buffer that waits for its drain
  property p_step_into_free_buffer;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    step_work |-> !full_r[i_p_step.buffer] && !(drain_active_r && drain_buf_r == i_p_step.buffer);
  endproperty
  a_step_into_free_buffer :
  assert property (p_step_into_free_buffer);

  property p_one_reader;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    step_work && drain_rd |-> i_p_step.buffer != drain_buf_r;
  endproperty
  a_one_reader :
  assert property (p_one_reader);

  // Accumulations and their jobs alternate between the buffers
  property p_job_order;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    job_push && last_job_known_r |-> i_job.buffer != last_job_buf_r;
  endproperty
  a_job_order :
  assert property (p_job_order);

  property p_acc_order;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_p_valid && i_p_step.acc_last && last_acc_known_r |-> i_p_step.buffer != last_acc_buf_r;
  endproperty
  a_acc_order :
  assert property (p_acc_order);

  // F(4x4) is FP16 only, with at most one round of tiles
  property p_job_tiles;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    job_push |-> i_job.tiles != '0 && i_job.tiles <= 7'(ACC_ROWS) &&
      (i_job.mode != MODE_WINO4 || i_job.fp16 && i_job.tiles <= 7'(ROUND_ROWS));
  endproperty
  a_job_tiles :
  assert property (p_job_tiles);

  // Drain handshake holds its beat while stalled
  property p_drain_hold;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_drain_valid && !i_drain_ready |=> o_drain_valid && $stable(
        o_drain
    );
  endproperty
  a_drain_hold :
  assert property (p_drain_hold);

  property p_one_transform;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) !(x2_valid_r && fpx_out_valid);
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
`endif

endmodule
