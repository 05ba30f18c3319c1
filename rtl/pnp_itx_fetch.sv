// Input transform line buffer

module pnp_itx_fetch
  import pnp_pkg::*;
  import pnp_itx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_step_valid,
    input step_t i_step,
    output logic o_step_ready,
    output logic [ITX_PORTS-1:0] o_sp_valid,
    output spad_addr_t [ITX_PORTS-1:0] o_sp_addr,
    input logic [ITX_PORTS-1:0] i_sp_gnt,
    input spad_word_t [ITX_PORTS-1:0] i_sp_rdata,
    input logic [ITX_PORTS-1:0] i_sp_rvalid,
    input logic i_down_idle,
    output logic o_win_valid,
    output step_t o_win_step,
    output window_t o_window,
    input logic i_clear,
    output logic o_idle
);

  localparam int unsigned PORTS = ITX_PORTS;
  localparam int unsigned SHIFT_W = $clog2(PORTS);
  localparam int unsigned COL_W = 13;
  localparam int unsigned FIRST_ROWS = 4;
  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned FIFO_CW = $clog2(FIFO_DEPTH) + 1;
  localparam int unsigned BEAT_W = 2;
  localparam int unsigned PACE_W = $clog2(FP_STEP_CYCLES);

  typedef logic [PORTS-1:0] port_mask_t;
  typedef logic [COL_W-1:0] col_t;
  typedef logic [SHIFT_W-1:0] shift_t;
  typedef logic [BEAT_W-1:0] beat_t;

  // Step buffer
  logic fifo_push;
  logic fifo_pop;
  logic format_ok;
  logic format_r;
  logic pipe_empty;
  logic fifo_empty;
  logic fifo_full;
  logic [FIFO_CW-1:0] fifo_count;
  logic step_ready_r;
  step_t head;

  // Row stage
  logic row_valid_r;
  step_t row_step_r;
  spad_addr_t row_base_r;
  spad_addr_t row_pair_base_r;
  logic row_advance;
  logic head_phase;
  spad_addr_t head_rows;
  spad_addr_t head_base;
  spad_addr_t head_pair_base;
  logic [15:0] head_span;
  logic [15:0] row_span_r;

  // Row stage window slots
  logic row_wino2;
  logic row_wino4;
  logic row_phase;
  logic row_wide;
  logic row_sparse;
  logic row_pair_on;
  col_t row_col;
  col_t row_word;
  port_mask_t row_forced;
  logic [4:0] row_words;
  logic [4:0] row_group;
  beat_t row_beats;
  port_mask_t [WIN_BEATS-1:0] row_need;
  spad_addr_t [PORTS-1:0] row_addr;
  spad_addr_t [FIRST_ROWS-1:0] row_offset;

  // Previous step of the pass
  logic key_valid_r;
  mode_e key_mode_r;
  logic key_fp16_r;
  logic key_stride2_r;
  logic key_sparse_r;
  logic [1:0] key_round_r;
  spad_addr_t key_plane_r;
  spad_addr_t key_pair_r;
  logic [15:0] key_pitch_r;
  logic [10:0] key_iy_r;
  col_t key_col_r;
  port_mask_t [WIN_BEATS-1:0] key_need_r;
  logic row_continues;
  col_t row_col_shift;
  port_mask_t [WIN_BEATS-1:0] row_reuse;
  port_mask_t [WIN_BEATS-1:0] key_need_moved;

  // Request stage
  logic req_valid_r;
  step_t req_step_r;
  beat_t req_beat_r;
  beat_t req_beats_r;
  port_mask_t req_pend_r;
  spad_addr_t [PORTS-1:0] req_addr_r;
  port_mask_t [WIN_BEATS-1:0] req_fetch_r;
  port_mask_t [WIN_BEATS-1:0] req_reuse_r;
  shift_t req_shift_r;
  logic req_beat_last;
  logic req_granted;
  logic req_paced;
  logic beat_done;
  logic step_done;
  logic [PACE_W-1:0] pace_r;
  port_mask_t next_fetch;
  spad_addr_t req_pitch;
  spad_addr_t [WIN_BEATS-1:1][1:0] beat_step;
  spad_addr_t [1:0] next_step;
  spad_addr_t [PORTS-1:0] next_addr;
  port_mask_t beat_reuse;
  spad_word_t [PORTS-1:0] arrive_words;

  // Read latency stages
  logic [SPAD_RD_LAT-1:0] lat_valid_r;
  step_t lat_step_r[SPAD_RD_LAT];
  beat_t lat_beat_r[SPAD_RD_LAT];
  logic lat_last_r[SPAD_RD_LAT];
  port_mask_t lat_reuse_r[SPAD_RD_LAT];
  shift_t lat_shift_r[SPAD_RD_LAT];

  // Window assembly
  spad_word_t [PORTS-1:0] hold_r;
  window_t window_r;
  spad_word_t [PORTS-1:0] shift_stage[SHIFT_W+1];
  spad_word_t [PORTS-1:0] shifted;
  spad_word_t [PORTS-1:0] assembled;
  logic win_valid_r;
  step_t win_step_r;
  logic arrive_valid;
  step_t arrive_step;
  beat_t arrive_beat;
  logic arrive_last;
  port_mask_t arrive_reuse;
  shift_t arrive_shift;

  // Buffer two steps
  // Load the ready register from the buffer's next fill, because the sequencer's
  // step logic behind it already fills its cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_ready_r <= 1'b1;
    end else if (i_clear) begin
      step_ready_r <= 1'b1;
    end else begin
      step_ready_r <= (fifo_count + FIFO_CW'(fifo_push) - FIFO_CW'(fifo_pop)) != FIFO_CW'(FIFO_DEPTH);
    end
  end

  assign o_step_ready = step_ready_r;
  assign fifo_push = i_step_valid & o_step_ready;

  pnp_fifo #(
      .WIDTH($bits(step_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_step_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_push (fifo_push),
      .i_data (i_step),
      .i_pop  (fifo_pop),
      .o_data (head),
      .o_empty(fifo_empty),
      .o_full (fifo_full),
      .o_count(fifo_count)
  );

  // Hold a step of the other format until the pipeline drains, so formats never overtake
  assign pipe_empty = ~row_valid_r & ~req_valid_r & (lat_valid_r == '0) & ~win_valid_r &
      i_down_idle;
  assign format_ok = (head.fp16 == format_r) | pipe_empty;
  assign fifo_pop = ~fifo_empty & (~row_valid_r | row_advance) & format_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      format_r <= 1'b0;
    end else if (i_clear) begin
      format_r <= 1'b0;
    end else if (fifo_pop) begin
      format_r <= head.fp16;
    end
  end

  // Find the first row and row step
  // Stride-2 F(2x2) starts at row iy + p and steps two rows.
  // A sparse step starts the second plane of its pair at the same row.
  assign head_phase = (head.mode == MODE_WINO2) & head.stride2;
  assign head_rows = spad_addr_t'(head.iy * head.row_pitch);
  assign head_base = head.plane_base + head_rows +
      ((head_phase & head.round[1]) ? spad_addr_t'(head.row_pitch) : '0);
  assign head_pair_base = head.pair_base + head_rows;
  assign head_span = head_phase ? head.row_pitch << 1 : head.row_pitch;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_valid_r <= 1'b0;
    end else if (i_clear) begin
      row_valid_r <= 1'b0;
    end else if (fifo_pop) begin
      row_valid_r <= 1'b1;
    end else if (row_advance) begin
      row_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fifo_pop) begin
      row_step_r <= head;
      row_base_r <= head_base;
      row_pair_base_r <= head_pair_base;
      row_span_r <= head_span;
    end
  end

  // Size the window
  // Phase tiles count columns in pixel pairs, so a 3-column step shifts three slots in
  // both formats and FP16 slot b reads word ix + q + 2b. A sparse row takes two words
  // of its first plane in slots 0 and 1 and two of the second in slots 2 and 3.
  assign row_wino2 = (row_step_r.mode == MODE_WINO2);
  assign row_sparse = row_wino2 & row_step_r.sparse;
  assign row_pair_on = row_sparse & (row_step_r.pair_mask != '0);
  assign row_wino4 = (row_step_r.mode == MODE_WINO4);
  assign row_phase = row_wino2 & row_step_r.stride2;
  assign row_wide = row_step_r.fp16 & row_step_r.stride2 & ~row_wino2 & ~row_wino4;
  assign row_col = (row_step_r.fp16 & ~row_phase) ? col_t'(row_step_r.ix) :
      col_t'(row_step_r.ix >> 1);
  assign row_word = (row_step_r.fp16 & row_phase) ? {row_col[COL_W-2:0], row_step_r.round[0]} :
      row_col;
  assign row_beats = (row_wino4 & ~row_step_r.idle) ? beat_t'(WIN_BEATS) : beat_t'(1);

  // Skip phase-tile forced zeros
  always_comb begin
    for (int j = 0; j < PORTS; j++) begin
      row_forced[j] = row_phase & ((row_step_r.round[1] & (j / 4 == 3)) |
                                   (row_step_r.round[0] & (j % 4 == 3)));
    end
  end

  always_comb begin
    if (row_wino4) begin
      row_words = 5'd6;
      row_group = 5'd8;
    end else if (row_sparse) begin
      row_words = 5'd2;
      row_group = 5'd2;
    end else if (row_wino2) begin
      row_words = (row_step_r.fp16 || row_phase) ? 5'd4 : 5'd2 + 5'(row_step_r.ix[0]);
      row_group = 5'd4;
    end else begin
      row_words = (row_step_r.fp16 || row_step_r.stride2) ? 5'd16 : 5'd8 + 5'(row_step_r.ix[0]);
      row_group = 5'd16;
    end
  end

  // First-beat row offsets
  always_comb begin
    row_offset[0] = '0;
    row_offset[1] = spad_addr_t'(row_span_r);
    row_offset[2] = spad_addr_t'(row_span_r) << 1;
    row_offset[3] = row_offset[2] + row_offset[1];
  end

  // Map slots to first-beat words
  always_comb begin
    for (int j = 0; j < PORTS; j++) begin
      for (int b = 0; b < WIN_BEATS; b++) begin
        if (row_wino4) begin
          row_need[b][j] = ~row_step_r.idle & (5'(j % 8) < row_words);
        end else if (row_sparse) begin
          row_need[b][j] = ~row_step_r.idle & (b == 0) & ((j % 4 < 2) | row_pair_on);
        end else if (row_wino2) begin
          row_need[b][j] = ~row_step_r.idle & (b == 0) & (5'(j % 4) < row_words) & ~row_forced[j];
        end else begin
          row_need[b][j] = ~row_step_r.idle & (b == 0) & (5'(j) < row_words);
        end
      end
      if (row_wino4) begin
        row_addr[j] = row_base_r + row_offset[2*(j/8)] + spad_addr_t'(row_col) +
            spad_addr_t'(j % 8);
      end else if (row_sparse) begin
        row_addr[j] = ((j % 4 < 2) ? row_base_r : row_pair_base_r) + row_offset[j/4] +
            spad_addr_t'(row_col) + spad_addr_t'(j % 2);
      end else if (row_wino2) begin
        row_addr[j] = row_base_r + row_offset[j/4] + spad_addr_t'(row_word) +
            ((row_step_r.fp16 & row_phase) ? spad_addr_t'(2 * (j % 4)) : spad_addr_t'(j % 4));
      end else begin
        row_addr[j] = row_base_r + spad_addr_t'(row_col) +
            (row_wide ? spad_addr_t'(2 * j) : spad_addr_t'(j));
      end
    end
  end

  // Reuse words shared with the previous step
  // FP16 stride-2 direct windows skip words and never overlap, so they fetch every word.
  assign row_col_shift = row_col - key_col_r;
  assign row_continues = key_valid_r & ~row_step_r.idle & ~row_wide &
      (row_step_r.mode == key_mode_r) & (row_step_r.fp16 == key_fp16_r) &
      (row_step_r.stride2 == key_stride2_r) & (row_step_r.plane_base == key_plane_r) &
      (row_step_r.sparse == key_sparse_r) & (~row_sparse | (row_step_r.pair_base == key_pair_r)) &
      (row_step_r.row_pitch == key_pitch_r) & (row_step_r.iy == key_iy_r) &
      (~row_phase | (row_step_r.round == key_round_r)) & (row_col >= key_col_r) &
      (row_col_shift < col_t'(PORTS));

  always_comb begin
    for (int b = 0; b < WIN_BEATS; b++) begin
      key_need_moved[b] = key_need_r[b] >> row_col_shift;
      for (int j = 0; j < PORTS; j++) begin
        logic [4:0] place;
        if (row_wino4) begin
          place = 5'(j % 8);
        end else if (row_sparse) begin
          place = 5'(j % 2);
        end else if (row_wino2) begin
          place = 5'(j % 4);
        end else begin
          place = 5'(j);
        end
        row_reuse[b][j] = row_continues & row_need[b][j] & key_need_moved[b][j] &
            (place + 5'(row_col_shift) < row_group);
      end
    end
  end

  // Hold the previous step's key
  // Drop it at a task end, because the DMA can reload the region before the next task.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_valid_r <= 1'b0;
    end else if (i_clear) begin
      key_valid_r <= 1'b0;
    end else if (row_advance) begin
      if (row_step_r.task_last) begin
        key_valid_r <= 1'b0;
      end else if (!row_step_r.idle) begin
        key_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (row_advance && !row_step_r.idle) begin
      key_mode_r <= row_step_r.mode;
      key_fp16_r <= row_step_r.fp16;
      key_stride2_r <= row_step_r.stride2;
      key_sparse_r <= row_step_r.sparse;
      key_round_r <= row_step_r.round;
      key_plane_r <= row_step_r.plane_base;
      key_pair_r <= row_step_r.pair_base;
      key_pitch_r <= row_step_r.row_pitch;
      key_iy_r <= row_step_r.iy;
      key_col_r <= row_col;
      key_need_r <= row_need;
    end
  end

  // Step the F(4x4) beat addresses
  // Stepping rows {0, 2} to {1, 3} to {4, 5}, rather than storing every beat's addresses,
  // takes 512 registers off the grant's enable and closes timing through the arbiter.
  assign req_pitch = spad_addr_t'(req_step_r.row_pitch);

  always_comb begin
    beat_step[1] = {req_pitch, req_pitch};
    beat_step[2] = {req_pitch << 1, req_pitch + (req_pitch << 1)};
  end

  // Select this and next beat
  always_comb begin
    next_fetch   = req_fetch_r[1];
    next_step    = beat_step[1];
    beat_reuse   = req_reuse_r[0];
    arrive_words = window_r[0];
    for (int b = 1; b < WIN_BEATS; b++) begin
      if (req_beat_r == beat_t'(b)) begin
        beat_reuse = req_reuse_r[b];
      end
      if (req_beat_r + beat_t'(1) == beat_t'(b)) begin
        next_fetch = req_fetch_r[b];
        next_step  = beat_step[b];
      end
      if (arrive_beat == beat_t'(b)) begin
        arrive_words = window_r[b];
      end
    end
  end

  // Step port addresses
  always_comb begin
    for (int j = 0; j < PORTS; j++) begin
      next_addr[j] = req_addr_r[j] + next_step[j/(PORTS/2)];
    end
  end

  // Issue missing words until granted
  // Pace the last beat of an FP16 step to FP_STEP_CYCLES after the previous one.
  assign req_beat_last = (req_beat_r + beat_t'(1) == req_beats_r);
  assign req_granted = req_valid_r & ((req_pend_r & ~i_sp_gnt) == '0);
  assign req_paced = ~req_step_r.fp16 | ~req_beat_last | (pace_r == '0);
  assign beat_done = req_granted & req_paced;
  assign step_done = beat_done & req_beat_last;
  assign row_advance = row_valid_r & (~req_valid_r | step_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      req_pend_r <= '0;
      req_beat_r <= '0;
      req_beats_r <= beat_t'(1);
      pace_r <= '0;
    end else if (i_clear) begin
      req_valid_r <= 1'b0;
      req_pend_r <= '0;
      req_beat_r <= '0;
      req_beats_r <= beat_t'(1);
      pace_r <= '0;
    end else begin
      if (row_advance) begin
        req_valid_r <= 1'b1;
        req_pend_r  <= row_need[0] & ~row_reuse[0];
        req_beat_r  <= '0;
        req_beats_r <= row_beats;
      end else if (beat_done && !req_beat_last) begin
        req_pend_r <= next_fetch;
        req_beat_r <= req_beat_r + beat_t'(1);
      end else begin
        if (step_done) begin
          req_valid_r <= 1'b0;
        end
        req_pend_r <= req_pend_r & ~i_sp_gnt;
      end
      if (step_done && req_step_r.fp16) begin
        pace_r <= PACE_W'(FP_STEP_CYCLES - 1);
      end else if (pace_r != '0) begin
        pace_r <= pace_r - PACE_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (row_advance) begin
      req_step_r  <= row_step_r;
      req_addr_r  <= row_addr;
      req_reuse_r <= row_reuse;
      req_shift_r <= shift_t'(row_col_shift);
      for (int b = 0; b < WIN_BEATS; b++) begin
        req_fetch_r[b] <= row_need[b] & ~row_reuse[b];
      end
    end else if (beat_done && !req_beat_last) begin
      req_addr_r <= next_addr;
    end
  end

  assign o_sp_valid = req_pend_r;
  assign o_sp_addr  = req_addr_r;

  // Track the read latency
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lat_valid_r <= '0;
    end else if (i_clear) begin
      lat_valid_r <= '0;
    end else begin
      lat_valid_r <= {lat_valid_r[SPAD_RD_LAT-2:0], beat_done};
    end
  end

  // Load the first stage every cycle, which keeps the grant off its enable
  always_ff @(posedge i_clk) begin
    lat_step_r[0]  <= req_step_r;
    lat_beat_r[0]  <= req_beat_r;
    lat_last_r[0]  <= req_beat_last;
    lat_reuse_r[0] <= beat_reuse;
    lat_shift_r[0] <= req_shift_r;
    for (int s = 1; s < SPAD_RD_LAT; s++) begin
      if (lat_valid_r[s-1]) begin
        lat_step_r[s]  <= lat_step_r[s-1];
        lat_beat_r[s]  <= lat_beat_r[s-1];
        lat_last_r[s]  <= lat_last_r[s-1];
        lat_reuse_r[s] <= lat_reuse_r[s-1];
        lat_shift_r[s] <= lat_shift_r[s-1];
      end
    end
  end

  assign arrive_valid = lat_valid_r[SPAD_RD_LAT-1];
  assign arrive_step  = lat_step_r[SPAD_RD_LAT-1];
  assign arrive_beat  = lat_beat_r[SPAD_RD_LAT-1];
  assign arrive_last  = lat_last_r[SPAD_RD_LAT-1];
  assign arrive_reuse = lat_reuse_r[SPAD_RD_LAT-1];
  assign arrive_shift = lat_shift_r[SPAD_RD_LAT-1];

  // Hold early words
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < PORTS; j++) begin
      if (i_sp_rvalid[j]) begin
        hold_r[j] <= i_sp_rdata[j];
      end
    end
  end

  // Shift reused words left
  always_comb begin
    shift_stage[0] = arrive_words;
    for (int level = 0; level < SHIFT_W; level++) begin
      for (int j = 0; j < PORTS; j++) begin
        if (!arrive_shift[level]) begin
          shift_stage[level+1][j] = shift_stage[level][j];
        end else if (j + (1 << level) < PORTS) begin
          shift_stage[level+1][j] = shift_stage[level][j+(1<<level)];
        end else begin
          shift_stage[level+1][j] = '0;
        end
      end
    end
  end

  assign shifted = shift_stage[SHIFT_W];

  always_comb begin
    for (int j = 0; j < PORTS; j++) begin
      if (arrive_reuse[j]) begin
        assembled[j] = shifted[j];
      end else if (i_sp_rvalid[j]) begin
        assembled[j] = i_sp_rdata[j];
      end else begin
        assembled[j] = hold_r[j];
      end
    end
  end

  // Register the window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_valid_r <= 1'b0;
    end else if (i_clear) begin
      win_valid_r <= 1'b0;
    end else begin
      win_valid_r <= arrive_valid & arrive_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (arrive_valid && arrive_last) begin
      win_step_r <= arrive_step;
    end
    for (int b = 0; b < WIN_BEATS; b++) begin
      if (arrive_valid && !arrive_step.idle && arrive_beat == beat_t'(b)) begin
        window_r[b] <= assembled;
      end
    end
  end

  assign o_win_valid = win_valid_r;
  assign o_win_step = win_step_r;
  assign o_window = window_r;
  assign o_idle = fifo_empty & ~row_valid_r & ~req_valid_r & (lat_valid_r == '0) & ~win_valid_r;

`ifndef SYNTHESIS
  function automatic logic outside_rows(spad_addr_t plane_base, logic [15:0] row_pitch,
                                        logic [10:0] iy, logic [2:0] rows, spad_addr_t addr);
    spad_addr_t first;
    logic [18:0] span;
    first = plane_base + spad_addr_t'(iy * row_pitch);
    span  = 19'(row_pitch) * 19'(rows);
    return 19'(spad_addr_t'(addr - first)) >= span;
  endfunction

  function automatic logic [2:0] rows_of(mode_e mode, logic stride2);
    if (mode == MODE_WINO4) return 3'd6;
    if (mode == MODE_WINO2) return stride2 ? 3'd7 : 3'd4;
    return 3'd1;
  endfunction

  // Forced-zero slots of phase tiles
  function automatic logic forced_slot(mode_e mode, logic stride2, logic [1:0] round, int j);
    return mode == MODE_WINO2 && stride2 && ((round[1] && j / 4 == 3) || (round[0] && j % 4 == 3));
  endfunction

  // Check ready against the buffer
  property p_step_ready;
    @(posedge i_clk) disable iff (!i_rst_n) o_step_ready == !fifo_full;
  endproperty
  a_step_ready :
  assert property (p_step_ready);

  // Check the step handshake
  property p_step_held;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_step_valid && !o_step_ready |=> i_step_valid && $stable(
        i_step
    );
  endproperty
  a_step_held :
  assert property (p_step_held);

  // Check supported modes
  property p_supported_step;
    @(posedge i_clk) disable iff (!i_rst_n)
    fifo_push && !i_step.idle |-> i_step.mode inside {MODE_DIRECT, MODE_WINO2, MODE_WINO4,
                                                      MODE_DW, MODE_CONV1, MODE_MATMUL} &&
        (i_step.mode != MODE_WINO4 || i_step.fp16) && (!i_step.stride2 || i_step.mode != MODE_WINO4);
  endproperty
  a_supported_step :
  assert property (p_supported_step);

  // Check sparse steps: INT8 F(2x2) stride 1 at an even column
  property p_sparse_step;
    @(posedge i_clk) disable iff (!i_rst_n)
    fifo_push && !i_step.idle && i_step.sparse |-> i_step.mode == MODE_WINO2 && !i_step.fp16 &&
        !i_step.stride2 && !i_step.ix[0];
  endproperty
  a_sparse_step :
  assert property (p_sparse_step);

  // Check that dense steps carry no pair
  property p_dense_no_pair;
    @(posedge i_clk) disable iff (!i_rst_n)
    fifo_push && !i_step.sparse |-> i_step.pair_mask == '0 && i_step.pair_base == '0;
  endproperty
  a_dense_no_pair :
  assert property (p_dense_no_pair);

  // Check even phase-tile columns
  property p_phase_origin;
    @(posedge i_clk) disable iff (!i_rst_n)
    fifo_push && !i_step.idle && i_step.mode == MODE_WINO2 && i_step.stride2 |-> !i_step.ix[0];
  endproperty
  a_phase_origin :
  assert property (p_phase_origin);

  // Check formats never mix
  property p_format_apart;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    fifo_pop && (row_valid_r || req_valid_r || lat_valid_r != '0 || win_valid_r) |->
        head.fp16 == format_r;
  endproperty
  a_format_apart :
  assert property (p_format_apart);

  property p_clear_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_clear |-> o_idle && !i_step_valid;
  endproperty
  a_clear_when_idle :
  assert property (p_clear_when_idle);

  for (genvar j = 0; j < PORTS; j++) begin : g_lane_checks
    // Check requests hold until granted
    property p_request_held;
      @(posedge i_clk) disable iff (!i_rst_n || i_clear)
      o_sp_valid[j] && !i_sp_gnt[j] |=> o_sp_valid[j] && $stable(
          o_sp_addr[j]
      );
    endproperty
    a_request_held :
    assert property (p_request_held);

    // Check granted requests retire
    property p_granted_once;
      @(posedge i_clk) disable iff (!i_rst_n || i_clear)
      o_sp_valid[j] && i_sp_gnt[j] && !row_advance && !beat_done |=> !o_sp_valid[j];
    endproperty
    a_granted_once :
    assert property (p_granted_once);

    // Check read data per grant
    // Check each direction apart, so a grant from before reset is never looked back at.
    property p_read_after_grant;
      @(posedge i_clk) disable iff (!i_rst_n || i_clear) o_sp_valid[j] && i_sp_gnt[j]
          |-> ##SPAD_RD_LAT i_sp_rvalid[j];
    endproperty
    a_read_after_grant :
    assert property (p_read_after_grant);

    property p_read_only_after_grant;
      @(posedge i_clk) disable iff (!i_rst_n || i_clear) i_sp_rvalid[j] |-> $past(
          o_sp_valid[j] && i_sp_gnt[j], SPAD_RD_LAT
      );
    endproperty
    a_read_only_after_grant :
    assert property (p_read_only_after_grant);

    // Check reads stay in plane
    // Slots 2 and 3 of each row read the second plane of a sparse step, and only when
    // its lanes are on.
    localparam bit PAIR_SLOT = (j % 4 >= 2);

    property p_inside_rows;
      @(posedge i_clk) disable iff (!i_rst_n)
      o_sp_valid[j] && !(req_step_r.sparse && PAIR_SLOT) |-> !outside_rows(
          req_step_r.plane_base,
          req_step_r.row_pitch,
          req_step_r.iy,
          rows_of(
              req_step_r.mode, req_step_r.stride2
          ),
          o_sp_addr[j]
      );
    endproperty
    a_inside_rows :
    assert property (p_inside_rows);

    property p_inside_pair_rows;
      @(posedge i_clk) disable iff (!i_rst_n)
      o_sp_valid[j] && req_step_r.sparse && PAIR_SLOT |-> req_step_r.pair_mask != '0 &&
          !outside_rows(
          req_step_r.pair_base, req_step_r.row_pitch, req_step_r.iy, 3'd4, o_sp_addr[j]
      );
    endproperty
    a_inside_pair_rows :
    assert property (p_inside_pair_rows);

    // Check forced zeros stay unread
    property p_forced_unread;
      @(posedge i_clk) disable iff (!i_rst_n) o_sp_valid[j] |-> !forced_slot(
          req_step_r.mode, req_step_r.stride2, req_step_r.round, j
      );
    endproperty
    a_forced_unread :
    assert property (p_forced_unread);
  end
`endif

endmodule
