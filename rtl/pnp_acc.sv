// Accumulator and output transform

module pnp_acc
  import pnp_pkg::*;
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
  localparam int unsigned OX_W = 13;
  localparam int unsigned OY_W = 11;
  localparam int unsigned META_W = OX_W + OY_W;
  localparam int unsigned JOBQ_DEPTH = 4;
  localparam int unsigned JOBQ_AW = $clog2(JOBQ_DEPTH);
  localparam int unsigned ROWQ_DEPTH = 4;
  localparam int unsigned ROWQ_AW = $clog2(ROWQ_DEPTH);
  localparam int unsigned BEATS_PER_ROW = GROUPS / DRAIN_PX;
  localparam int unsigned BEAT_AW = $clog2(BEATS_PER_ROW);

  localparam int unsigned XF_W = ACC_W + 2;
  typedef acc_t [GROUPS-1:0][LANES-1:0] acc_row_t;
  typedef logic signed [XF_W-1:0] xf_t;
  typedef xf_t [2*DRAIN_PX-1:0][LANES-1:0] xf_row_t;

  // Drained row waiting for the output transform
  typedef struct packed {
    acc_row_t data;
    logic [OX_W-1:0] ox;
    logic [OY_W-1:0] oy;
    logic quad;
    logic first;
    logic last;
    logic [JOBQ_AW-1:0] slot;
  } drow_t;

  // Step fields kept through the update
  typedef struct packed {
    logic buffer;
    logic [ROW_AW-1:0] row;
    logic acc_last;
    logic [OX_W-1:0] ox;
    logic [OY_W-1:0] oy;
  } upd_t;

  // Step pipeline: read, capture, add, write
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
  logic t3_buffer_r;
  logic [ROW_AW-1:0] t3_row_r;
  logic t3_last_r;
  logic [OX_W-1:0] t3_ox_r;
  logic [OY_W-1:0] t3_oy_r;
  acc_row_t t3_sum_r;
  acc_row_t t2_sum;
  acc_row_t t1_old;

  // RAM ports per buffer
  logic [BUFFERS-1:0] ram_re;
  logic [BUFFERS-1:0][ROW_AW-1:0] ram_raddr;
  logic [BUFFERS-1:0] ram_we;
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

  // Drain reader
  logic drain_active_r;
  logic drain_buf_r;
  logic [ROW_AW-1:0] drain_row_r;
  logic [ROW_AW-1:0] drain_last_row_r;
  logic drain_quad_r;
  logic [JOBQ_AW-1:0] drain_slot_r;
  logic drain_rd;
  logic drain_rd_last;
  logic d1_valid_r;
  logic d1_buf_r;
  logic d1_first_r;
  logic d1_last_r;
  logic d1_quad_r;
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
  logic rowq_pop;
  drow_t rowq_in;
  drow_t rowq_head;
  logic [ROWQ_AW+1:0] rowq_claimed;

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
    if (t1_work_r) begin
      t2_psum_r <= t1_psum_r;
      t2_old_r  <= t1_old;
    end
    if (t2_valid_r) begin
      t3_buffer_r <= t2_step_r.buffer;
      t3_row_r <= t2_step_r.row;
      t3_last_r <= t2_step_r.acc_last;
      t3_ox_r <= t2_step_r.ox;
      t3_oy_r <= t2_step_r.oy;
    end
    if (t2_work_r) begin
      t3_sum_r <= t2_sum;
    end
  end

  // Zero the old row of a writing step before it is registered
  // The add flag selects thousands of bits, so it is decoded with the buffer
  // select a stage early and leaves the adder stage a plain add.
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

  // Share each buffer's read port between steps and the drain
  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      ram_re[b] = 1'b0;
      ram_raddr[b] = drain_row_r;
      ram_we[b] = t3_work_r & (t3_buffer_r == 1'(b));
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
          .i_we(ram_we[b]),
          .i_waddr(t3_row_r),
          .i_wdata(t3_sum_r[g])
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
        .i_we(ram_we[b]),
        .i_waddr(t3_row_r),
        .i_wdata({t3_ox_r, t3_oy_r})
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
        if (t3_valid_r && t3_last_r && t3_buffer_r == 1'(b)) begin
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
  assign drain_rd_last = drain_rd & (drain_row_r == drain_last_row_r);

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
      drain_row_r <= '0;
      drain_last_row_r <= ROW_AW'(start_tiles - 7'd1);
      drain_quad_r <= start_mode == MODE_WINO2;
      drain_slot_r <= jobq_start_r;
    end else if (drain_rd) begin
      drain_row_r <= drain_row_r + 1'b1;
    end
    if (drain_rd) begin
      d1_buf_r   <= drain_buf_r;
      d1_first_r <= drain_row_r == '0;
      d1_last_r  <= drain_rd_last;
      d1_quad_r  <= drain_quad_r;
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
    rowq_in.quad = d1_quad_r;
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

  always_comb begin
    for (int e = 0; e < ROWQ_DEPTH; e++) begin
      rowq_load[e]  = rowq_push & (rowq_fill == (ROWQ_AW + 1)'(e));
      rowq_shift[e] = rowq_pop & ((ROWQ_AW + 1)'(e + 1) < rowq_count_r);
    end
  end

  // The last entry never shifts, and its source index wraps only to stay in range.
  for (genvar e = 0; e < ROWQ_DEPTH; e++) begin : g_rowq
    always_ff @(posedge i_clk) begin
      if (rowq_load[e]) begin
        rowq_r[e] <= rowq_in;
      end else if (rowq_shift[e]) begin
        rowq_r[e] <= rowq_r[(e+1)%ROWQ_DEPTH];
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

  // Stage one: pick a row beat, or the column pass of A^T M A
  assign x2_ready = ~x2_valid_r | i_drain_ready;
  assign x1_ready = ~x1_valid_r | x2_ready;
  assign x1_load  = (rowq_count_r != '0) & x1_ready;
  assign rowq_pop = x1_load & (rowq_head.quad | (beat_r == BEAT_AW'(BEATS_PER_ROW - 1)));

  always_comb begin
    x1_data = '0;
    if (rowq_head.quad) begin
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
      if (x1_load && !rowq_head.quad) begin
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
      x1_x_r <= rowq_head.ox + OX_W'(rowq_head.quad ? 0 : DRAIN_PX * beat_r);
      x1_y_r <= rowq_head.oy;
      x1_quad_r <= rowq_head.quad;
      x1_first_r <= rowq_head.first & (rowq_head.quad | (beat_r == '0));
      x1_last_r <= rowq_head.last & rowq_pop;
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

  // Drain beats
  assign o_drain_valid = x2_valid_r;

  always_comb begin
    o_drain.data = x2_data_r;
    o_drain.x = x2_x_r;
    o_drain.y = x2_y_r;
    o_drain.quad = x2_quad_r;
    o_drain.first = x2_first_r;
    o_drain.last = x2_last_r;
    o_drain.job = jobq_r[x2_slot_r];
  end

  // Queued jobs of unfinished accumulations and completed buffers without a
  // job do not count as busy, so an abort can reach idle and clear them.
  assign o_idle = ~t1_valid_r & ~t2_valid_r & ~t3_valid_r & ~job_start & ~drain_active_r
      & ~d1_valid_r & (rowq_count_r == '0) & ~x1_valid_r & ~x2_valid_r;

`ifndef SYNTHESIS
  logic last_job_known_r;
  logic last_job_buf_r;
  logic last_acc_known_r;
  logic last_acc_buf_r;

  // Track buffer order for the assertions
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      last_job_known_r <= 1'b0;
      last_job_buf_r   <= 1'b0;
      last_acc_known_r <= 1'b0;
      last_acc_buf_r   <= 1'b0;
    end else begin
      if (job_push) begin
        last_job_known_r <= 1'b1;
        last_job_buf_r   <= i_job.buffer;
      end
      if (i_p_valid && i_p_step.acc_last) begin
        last_acc_known_r <= 1'b1;
        last_acc_buf_r   <= i_p_step.buffer;
      end
    end
  end

  // No step reads a row whose update is still in flight
  property p_row_hazard;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    step_work |->
      !(t1_work_r && t1_step_r.buffer == i_p_step.buffer && t1_step_r.row == i_p_step.row) &&
      !(t2_work_r && t2_step_r.buffer == i_p_step.buffer && t2_step_r.row == i_p_step.row) &&
      !(t3_work_r && t3_buffer_r == i_p_step.buffer && t3_row_r == i_p_step.row);
  endproperty
  a_row_hazard :
  assert property (p_row_hazard);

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

  property p_job_tiles;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    job_push |-> i_job.tiles != '0 && i_job.tiles <= 7'(ACC_ROWS) && !i_job.fp16 &&
      (i_job.mode != MODE_WINO4);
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

  property p_rowq_bound;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    rowq_push |-> rowq_count_r < (ROWQ_AW + 1)'(ROWQ_DEPTH) || rowq_pop;
  endproperty
  a_rowq_bound :
  assert property (p_rowq_bound);

  property p_rowq_pop_nonempty;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) rowq_pop |-> rowq_count_r != '0;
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
