// Compute sequencer

module pnp_seq_comp
  import pnp_pkg::*;
  import pnp_seq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input layer_cfg_t [LAYERS-1:0] i_cfg,
    input desc_t [LAYERS-1:0] i_desc,
    input logic i_task_valid,
    input ctask_t i_task,
    output logic o_task_ready,
    output logic o_kreq_valid,
    output kreq_t o_kreq,
    input logic i_kreq_ready,
    input logic i_kset_full,
    output logic o_step_valid,
    output step_t o_step,
    input logic i_step_ready,
    input logic i_retire_valid,
    input logic i_retire_task_last,
    output logic o_job_valid,
    output job_t o_job,
    input logic i_job_ready,
    input logic i_drained_valid,
    input logic i_drained_buf,
    output logic o_open,
    output serial_t o_open_serial,
    output logic o_wait_buffer,
    output logic o_open_job,
    output logic o_idle
);

  localparam int unsigned ENTRIES = 2;
  localparam int unsigned ROUND_ROWS = 16;
  localparam int unsigned TASKS_W = 4;

  // A step reaches the array this many cycles after its retire
  localparam int unsigned RETIRE_LEAD = 1;
  localparam int unsigned FLUSH_INT8 = RETIRE_LEAD + MAC_LAT;
  localparam int unsigned FLUSH_FP16 = RETIRE_LEAD + MAC_LAT_FP + ACC_FP_TAIL;
  localparam int unsigned FLUSH_W = $clog2(FLUSH_FP16 + 1);
  localparam int unsigned GAP_W = $clog2(FP_STEP_CYCLES);

  typedef enum logic [1:0] {
    S_IDLE,
    S_WAIT,
    S_PAD,
    S_STEP
  } step_state_e;

  // Started tasks, read by the kernel request and step iterators
  ctask_t [ENTRIES-1:0] tbuf_r;
  logic [ENTRIES-1:0] tbuf_buf_r;
  logic [ENTRIES-1:0] tbuf_valid_r;
  logic wp_r;
  logic kp_r;
  logic sp_r;
  logic last_buf_r;
  logic [ENTRIES-1:0] kreq_done_r;

  // Kernel request iterator
  blk_t k_ib_r;
  logic [3:0] k_sub_r;
  logic [WBUF_AW-2:0] k_word_r;

  // Step iterator
  step_state_e s_state_r;
  blk_t s_ib_r;
  logic [3:0] s_sub_r;
  cnt_t s_tile_r;
  cnt_t s_pad_r;
  cnt_t s_col_r;
  logic s_pair_r;
  logic [12:0] s_ix_r;
  logic [12:0] s_ix0_r;
  logic [10:0] s_iy_r;
  logic [12:0] s_ox_r;
  logic [12:0] s_ox0_r;
  logic [10:0] s_oy_r;
  spad_addr_t s_plane_r;
  spad_addr_t s_pair_plane_r;
  logic [ENTRIES-1:0] busy_r;
  logic job_sent_r;
  logic kset_stale_r;
  logic last_fp16_r;
  logic [FLUSH_W-1:0] flush_r;
  logic [GAP_W-1:0] gap_r;
  logic fired_fp16_r;
  logic [TASKS_W-1:0] tasks_out_r;
  logic open_r;
  serial_t open_serial_r;

  // Each iterator reads only some fields of its task and layer
  /* verilator lint_off UNUSEDSIGNAL */
  ctask_t kt;
  ctask_t st;
  layer_cfg_t kc;
  layer_cfg_t sc;
  desc_t sd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic st_buf;
  logic [ENTRIES-1:0] open_buf;
  logic [3:0] k_subs;
  logic [3:0] s_subs;
  logic k_last_block;
  logic s_last_block;
  blk_t k_ib_step;
  blk_t s_ib_step;
  logic [LANES-1:0] k_pair_mask;
  logic [LANES-1:0] s_pair_mask;
  logic k_last_pass;
  logic s_last_pass;
  logic s_first_pass;
  logic s_acc_start;
  logic s_fmt_hold;
  logic s_go;
  logic s_pad_needed;
  logic s_last_tile;
  logic [12:0] s_out_dx;
  logic [10:0] s_out_dy;
  logic k_rounds;
  logic s_rounds;
  logic [3:0] s_ky;
  logic s_next_ib;
  logic [3:0] s_next_sub;
  logic [3:0] s_next_tap;
  logic [3:0] s_start_tap;
  logic s_direct;
  logic s_chain;
  logic [3:0] s_kx;
  logic step_fire;
  logic kreq_fire;
  logic kp_next;
  logic job_fire;
  logic accept;
  logic task_done;

  assign kt = tbuf_r[kp_r];
  assign st = tbuf_r[sp_r];
  assign kc = i_cfg[kt.tag];
  assign sc = i_cfg[st.tag];
  assign sd = i_desc[st.tag];
  assign st_buf = tbuf_buf_r[sp_r];

  // Passes per input block: taps, F(4x4) position rounds or stride-2 F(2x2) phases
  function automatic logic [3:0] subs_of(input mode_e mode, input logic wino_s2);
    unique case (mode)
      MODE_DIRECT, MODE_DW: return 4'd9;
      MODE_WINO4: return 4'd3;
      default: return wino_s2 ? 4'd4 : 4'd1;
    endcase
  endfunction

  assign k_subs = subs_of(kc.mode, kc.wino_s2);
  assign s_subs = subs_of(sc.mode, sc.wino_s2);
  assign k_rounds = (kc.mode == MODE_WINO4) || kc.wino_s2;
  assign s_rounds = (sc.mode == MODE_WINO4) || sc.wino_s2;

  // A sparse pass covers two input blocks, and the last pair of an odd count only one
  assign k_ib_step = kc.sparse ? BLK_W'(2) : BLK_W'(1);
  assign s_ib_step = sc.sparse ? BLK_W'(2) : BLK_W'(1);
  assign k_last_block = (k_ib_r + BLK_W'(1) == kt.nib) ||
      (kc.sparse && (k_ib_r + BLK_W'(2) == kt.nib));
  assign s_last_block = (s_ib_r + BLK_W'(1) == st.nib) ||
      (sc.sparse && (s_ib_r + BLK_W'(2) == st.nib));
  assign k_last_pass = k_last_block && (k_sub_r + 4'd1 == k_subs);
  assign s_last_pass = s_last_block && (s_sub_r + 4'd1 == s_subs);
  assign s_first_pass = (s_ib_r == 0) && (s_sub_r == 0);
  assign s_acc_start = st.acc_first && s_first_pass;
  assign s_out_dx = 13'(tile_px(sc.wino_s2, tile_w_log(sc.mode), TILE_W'(1)));
  assign s_out_dy = 11'(tile_px(sc.wino_s2, 3'(tile_h_log(sc.mode)), TILE_W'(1)));
  assign s_next_ib = (s_sub_r + 4'd1 == s_subs);
  assign s_next_sub = s_next_ib ? 4'd0 : s_sub_r + 4'd1;

  // Tap of the next pass in direct modes. It is formed without the layer's pass count and
  // masked by the mode last, because it feeds the window origin at the start of a pass.
  assign s_next_tap = (s_sub_r == 4'd8) ? 4'd0 : s_sub_r + 4'd1;
  assign s_start_tap = (s_state_r == S_STEP) ? s_next_tap : s_sub_r;
  assign s_direct = sc.mode inside {MODE_DIRECT, MODE_DW};

  always_comb begin
    unique case (s_start_tap)
      4'd1: {s_ky, s_kx} = {4'd0, 4'd1};
      4'd2: {s_ky, s_kx} = {4'd0, 4'd2};
      4'd3: {s_ky, s_kx} = {4'd1, 4'd0};
      4'd4: {s_ky, s_kx} = {4'd1, 4'd1};
      4'd5: {s_ky, s_kx} = {4'd1, 4'd2};
      4'd6: {s_ky, s_kx} = {4'd2, 4'd0};
      4'd7: {s_ky, s_kx} = {4'd2, 4'd1};
      4'd8: {s_ky, s_kx} = {4'd2, 4'd2};
      default: {s_ky, s_kx} = {4'd0, 4'd0};
    endcase
    if (!s_direct) {s_ky, s_kx} = '0;
  end

  // Lanes of the second block of each sparse pair, none past IB
  always_comb begin
    k_pair_mask = (kt.ib0 + k_ib_r + BLK_W'(2) == kc.ib) ? kc.in_mask_last : '1;
    if (!kc.sparse || (kt.ib0 + k_ib_r + BLK_W'(1) == kc.ib)) k_pair_mask = '0;
    s_pair_mask = (st.ib0 + s_ib_r + BLK_W'(2) == sc.ib) ? sc.in_mask_last : '1;
    if (!sc.sparse || (st.ib0 + s_ib_r + BLK_W'(1) == sc.ib)) s_pair_mask = '0;
  end

  // Accept a started task
  assign accept = i_task_valid && o_task_ready;
  assign o_task_ready = !tbuf_valid_r[wp_r];

  // Kernel requests run up to one task ahead of the steps
  always_comb begin
    o_kreq = '0;
    o_kreq.mode = kc.mode;
    o_kreq.fp16 = kc.fp16;
    o_kreq.stride2 = kc.stride2;
    o_kreq.sparse = kc.sparse;
    o_kreq.half = kt.wgt_half;
    o_kreq.word = k_word_r;
    o_kreq.tap = (kc.mode inside {MODE_DIRECT, MODE_DW}) ? k_sub_r : 4'd0;
    o_kreq.round = k_rounds ? k_sub_r[1:0] : 2'd0;
    o_kreq.in_mask = (kt.ib0 + k_ib_r + BLK_W'(1) == kc.ib) ? kc.in_mask_last : '1;
    o_kreq.pair_mask = k_pair_mask;
    o_kreq.sum_clear = kt.acc_first && (k_ib_r == 0) && (k_sub_r == 0);
    o_kreq.sum_last = kt.acc_last && k_last_pass;
    o_kreq.buffer = tbuf_buf_r[kp_r];
  end

  assign o_kreq_valid = tbuf_valid_r[kp_r] && !kreq_done_r[kp_r];
  assign kreq_fire = o_kreq_valid && i_kreq_ready;
  assign kp_next = (kreq_fire && k_last_pass) ? !kp_r : kp_r;

  // Hold the first step of a new format until every step of the old one has retired and
  // left the array, so results of the two formats never meet at the accumulator
  assign s_fmt_hold = (sc.fp16 != last_fp16_r) && ((tasks_out_r != 0) || (flush_r != 0));

  // Pass start: shadow set loaded, buffer drained, job queued
  assign s_go = (s_state_r == S_WAIT) && i_kset_full && !kset_stale_r && !s_fmt_hold &&
      (!s_acc_start || job_sent_r || job_fire);
  assign s_pad_needed = !s_acc_start && (st.tiles < CNT_W'(ACC_RMW_LAT));
  assign s_last_tile = (s_tile_r + CNT_W'(1) == st.tiles);
  assign task_done = step_fire && (s_state_r == S_STEP) && s_last_tile && s_last_pass;

  // Start the next pass of the task right after this one when its weights are ready
  assign s_chain = step_fire && (s_state_r == S_STEP) && s_last_tile && !s_last_pass &&
      i_kset_full && !kset_stale_r && !o_step.swap && (st.tiles >= CNT_W'(ACC_RMW_LAT));

  // Job of the accumulation
  always_comb begin
    o_job = '0;
    o_job.buffer = st_buf;
    o_job.mode = sc.mode;
    o_job.fp16 = sc.fp16;
    o_job.stride2 = sc.stride2;
    o_job.sparse = sc.sparse;
    o_job.tiles = st.tiles;
    o_job.tile_cols = st.tile_cols;
    o_job.pool_pairs = sc.pool_pairs;
    o_job.post = sd.post;
    o_job.desc_idx = sc.desc_idx;
    o_job.out_half = st.out_half;
    o_job.out_region.base = sd.out_base[st.out_half];
    o_job.out_region.row_pitch = sd.out_rp;
    o_job.out_region.plane_pitch = sd.out_pp;
    o_job.out_plane = st.out_plane;
    o_job.res_half = st.res_half;
    o_job.res_region.base = sd.res_base[st.res_half];
    o_job.res_region.row_pitch = sd.res_rp;
    o_job.res_region.plane_pitch = sd.res_pp;
    o_job.res_plane = st.out_plane;
    o_job.par_half = st.par_half;
    o_job.par_word = st.par_word;
    o_job.out_mask = (st.ob + BLK_W'(1) == sc.ob) ? sc.out_mask_last : '1;
    o_job.out_last = st.out_last;
    o_job.res_last = st.res_last;
    o_job.par_last = st.par_last;
  end

  assign o_job_valid = (s_state_r == S_WAIT) && s_acc_start && !job_sent_r && !busy_r[st_buf];
  assign job_fire = o_job_valid && i_job_ready;
  assign o_wait_buffer = (s_state_r == S_WAIT) && s_acc_start && !job_sent_r && busy_r[st_buf];

  // Step payload
  always_comb begin
    o_step = '0;
    o_step.mode = sc.mode;
    o_step.fp16 = sc.fp16;
    o_step.stride2 = sc.stride2;
    o_step.sparse = sc.sparse;
    o_step.round = s_rounds ? s_sub_r[1:0] : 2'd0;
    o_step.lane_mask = (st.ib0 + s_ib_r + BLK_W'(1) == sc.ib) ? sc.in_mask_last : '1;
    o_step.pair_mask = s_pair_mask;
    o_step.plane_base = s_plane_r;
    o_step.pair_base = sc.sparse ? s_pair_plane_r : '0;
    o_step.row_pitch = sd.in_rp;
    o_step.ix = s_ix_r;
    o_step.iy = s_iy_r;
    o_step.ox = s_ox_r;
    o_step.oy = s_oy_r;
    o_step.row = 6'(s_tile_r) + ((sc.mode == MODE_WINO4) ? 6'(s_sub_r) * 6'(ROUND_ROWS) : 6'd0);
    o_step.buffer = st_buf;
    o_step.add = !(st.acc_first && (s_ib_r == 0) && ((sc.mode == MODE_WINO4) || (s_sub_r == 0)));
    o_step.swap = (s_state_r == S_STEP) && (s_tile_r == 0);
    o_step.acc_last = (s_state_r == S_STEP) && st.acc_last && s_last_pass && s_last_tile;
    o_step.task_last = (s_state_r == S_STEP) && s_last_pass && s_last_tile;
    o_step.idle = (s_state_r == S_PAD);
  end

  // An FP16 step holds the array for FP_STEP_CYCLES cycles
  assign o_step_valid = ((s_state_r == S_PAD) || (s_state_r == S_STEP)) && (gap_r == 0);
  assign step_fire = o_step_valid && i_step_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      tbuf_r <= '0;
      tbuf_buf_r <= '0;
      tbuf_valid_r <= '0;
      kreq_done_r <= '0;
      wp_r <= 1'b0;
      kp_r <= 1'b0;
      sp_r <= 1'b0;
      last_buf_r <= 1'b1;
      k_ib_r <= '0;
      k_sub_r <= '0;
      k_word_r <= '0;
      s_state_r <= S_IDLE;
      s_ib_r <= '0;
      s_sub_r <= '0;
      s_tile_r <= '0;
      s_pad_r <= '0;
      s_col_r <= '0;
      s_pair_r <= 1'b0;
      s_ix_r <= '0;
      s_ix0_r <= '0;
      s_iy_r <= '0;
      s_ox_r <= '0;
      s_ox0_r <= '0;
      s_oy_r <= '0;
      s_plane_r <= '0;
      s_pair_plane_r <= '0;
      busy_r <= '0;
      job_sent_r <= 1'b0;
      kset_stale_r <= 1'b0;
      last_fp16_r <= 1'b0;
      flush_r <= '0;
      gap_r <= '0;
      fired_fp16_r <= 1'b0;
      tasks_out_r <= '0;
      open_r <= 1'b0;
      open_serial_r <= '0;
    end else begin
      // Take a started task; a new accumulation takes the other buffer
      if (accept) begin
        tbuf_r[wp_r] <= i_task;
        tbuf_valid_r[wp_r] <= 1'b1;
        kreq_done_r[wp_r] <= 1'b0;
        tbuf_buf_r[wp_r] <= i_task.acc_first ? !last_buf_r : last_buf_r;
        if (i_task.acc_first) last_buf_r <= !last_buf_r;
        wp_r <= !wp_r;
        open_r <= !i_task.acc_last;
        open_serial_r <= i_task.serial;
      end

      // Kernel requests
      if (kreq_fire) begin
        if (k_last_pass) begin
          kreq_done_r[kp_r] <= 1'b1;
          kp_r <= !kp_r;
          k_ib_r <= '0;
          k_sub_r <= '0;
          k_word_r <= tbuf_r[!kp_r].wgt_word;
        end else if (k_sub_r + 4'd1 == k_subs) begin
          k_sub_r  <= '0;
          k_ib_r   <= k_ib_r + k_ib_step;
          k_word_r <= k_word_r + (WBUF_AW - 1)'(kc.pair_words);
        end else begin
          k_sub_r <= k_sub_r + 4'd1;
        end
      end
      if (accept && (wp_r == kp_next)) begin
        k_word_r <= i_task.wgt_word;
      end

      // Shadow set already swapped in by an issued step
      if (step_fire && o_step.swap) begin
        kset_stale_r <= 1'b1;
      end else if (!i_kset_full) begin
        kset_stale_r <= 1'b0;
      end

      // Accumulator buffers in use until drained
      if (job_fire) begin
        busy_r[st_buf] <= 1'b1;
        job_sent_r <= 1'b1;
      end
      if (i_drained_valid) busy_r[i_drained_buf] <= 1'b0;

      // Array occupancy after each retire and FP16 step
      if (i_retire_valid) begin
        flush_r <= last_fp16_r ? FLUSH_W'(FLUSH_FP16) : FLUSH_W'(FLUSH_INT8);
      end else if (flush_r != 0) begin
        flush_r <= flush_r - 1'b1;
      end
      if (step_fire) fired_fp16_r <= o_step.fp16;
      if (step_fire && o_step.fp16) begin
        gap_r <= GAP_W'(FP_STEP_CYCLES - 1);
      end else if (gap_r != 0) begin
        gap_r <= gap_r - 1'b1;
      end

      // Tasks issued and not yet retired
      tasks_out_r <= tasks_out_r + TASKS_W'(task_done) -
          TASKS_W'(i_retire_valid && i_retire_task_last);

      // Step iterator
      unique case (s_state_r)
        S_IDLE: begin
          if (tbuf_valid_r[sp_r]) begin
            s_state_r <= S_WAIT;
            s_ib_r <= '0;
            s_sub_r <= '0;
            s_plane_r <= st.in_plane;
            s_pair_plane_r <= st.in_plane + sd.in_pp;
            job_sent_r <= 1'b0;
          end
        end

        S_WAIT: begin
          if (s_go) s_state_r <= s_pad_needed ? S_PAD : S_STEP;
        end

        S_PAD: begin
          if (step_fire) begin
            s_pad_r <= s_pad_r - CNT_W'(1);
            if (s_pad_r == CNT_W'(1)) s_state_r <= S_STEP;
          end
        end

        S_STEP: begin
          if (step_fire) begin
            s_tile_r <= s_tile_r + CNT_W'(1);
            if (sc.pool_pairs && !s_pair_r) begin
              s_pair_r <= 1'b1;
              s_iy_r   <= s_iy_r + (11'd1 << sc.stride2);
              s_oy_r   <= s_oy_r + 11'd1;
            end else begin
              s_pair_r <= 1'b0;
              if (s_col_r + CNT_W'(1) != st.ncols) begin
                s_col_r <= s_col_r + CNT_W'(1);
                s_ix_r  <= s_ix_r + (s_out_dx << sc.stride2);
                s_ox_r  <= s_ox_r + s_out_dx;
                if (sc.pool_pairs) begin
                  s_iy_r <= s_iy_r - (11'd1 << sc.stride2);
                  s_oy_r <= s_oy_r - 11'd1;
                end
              end else begin
                s_col_r <= '0;
                s_ix_r  <= s_ix0_r;
                s_ox_r  <= s_ox0_r;
                s_iy_r  <= s_iy_r + (s_out_dy << sc.stride2);
                s_oy_r  <= s_oy_r + s_out_dy;
              end
            end
            if (s_last_tile) begin
              if (s_last_pass) begin
                tbuf_valid_r[sp_r] <= 1'b0;
                sp_r <= !sp_r;
                s_state_r <= S_IDLE;

                // Take the next started task at once to save a cycle per task
                if (tbuf_valid_r[!sp_r]) begin
                  s_state_r <= S_WAIT;
                  s_ib_r <= '0;
                  s_sub_r <= '0;
                  s_plane_r <= tbuf_r[!sp_r].in_plane;
                  s_pair_plane_r <= tbuf_r[!sp_r].in_plane + i_desc[tbuf_r[!sp_r].tag].in_pp;
                  job_sent_r <= 1'b0;
                end
              end else begin
                if (!s_chain) s_state_r <= S_WAIT;
                s_sub_r <= s_next_sub;
                if (s_next_ib) begin
                  s_ib_r <= s_ib_r + s_ib_step;
                  s_plane_r <= s_plane_r + (sd.in_pp << sc.sparse);
                  s_pair_plane_r <= s_pair_plane_r + (sd.in_pp << sc.sparse);
                end
              end
            end
          end
        end

        default: s_state_r <= S_IDLE;
      endcase

      // First tile of a pass
      if (s_go || s_chain) begin
        s_tile_r <= '0;
        s_col_r <= '0;
        s_pair_r <= 1'b0;
        s_ix0_r <= (st.out_x0 << sc.stride2) + 13'(s_kx);
        s_ix_r <= (st.out_x0 << sc.stride2) + 13'(s_kx);
        s_iy_r <= st.in_row0 + 11'(s_ky);
        s_ox0_r <= st.out_x0;
        s_ox_r <= st.out_x0;
        s_oy_r <= st.out_y0;
        s_pad_r <= CNT_W'(ACC_RMW_LAT) - st.tiles;
        last_fp16_r <= sc.fp16;
      end
    end
  end

  assign o_open = open_r;
  assign o_open_serial = open_serial_r;

  // Report the drain job of the open accumulation apart, since an abort never finishes it
  assign open_buf = ENTRIES'(open_r) << last_buf_r;
  assign o_open_job = (busy_r & open_buf) != '0;
  assign o_idle = (tbuf_valid_r == '0) && (s_state_r == S_IDLE) && ((busy_r & ~open_buf) == '0) &&
      (tasks_out_r == 0);

  // Queue handshakes
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   o_kreq_valid && !i_kreq_ready |=> o_kreq_valid && $stable(
      o_kreq
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   o_step_valid && !i_step_ready |=> o_step_valid && $stable(
      o_step
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   o_job_valid && !i_job_ready |=> o_job_valid && $stable(
      o_job
  ));

  // FP16 steps keep their spacing, and a format change waits for an empty array
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   step_fire && o_step.fp16 |=> !o_step_valid [* (FP_STEP_CYCLES - 1)]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   step_fire && (o_step.fp16 != fired_fp16_r) |-> (tasks_out_r == 0) && (flush_r == 0));

  // Stride-2 F(2x2) passes of an input block run phases 0 to 3 in order, only phase 0 of the
  // first block writes, and F(4x4) rounds stay below 3
`ifndef SYNTHESIS
  logic [1:0] swap_round_r;
  logic swap_wino_s2_r;
  logic [1:0] kreq_round_r;
  logic kreq_wino_s2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      swap_round_r   <= 2'd3;
      swap_wino_s2_r <= 1'b0;
      kreq_round_r   <= 2'd3;
      kreq_wino_s2_r <= 1'b0;
    end else begin
      if (step_fire && o_step.swap) begin
        swap_round_r   <= o_step.round;
        swap_wino_s2_r <= sc.wino_s2;
      end
      if (kreq_fire) begin
        kreq_round_r   <= o_kreq.round;
        kreq_wino_s2_r <= kc.wino_s2;
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   step_fire && o_step.swap && sc.wino_s2 |->
                   ((o_step.round == 2'd0) ? (!swap_wino_s2_r || (swap_round_r == 2'd3)) :
                    (swap_wino_s2_r && (swap_round_r == o_step.round - 2'd1))));
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   kreq_fire && kc.wino_s2 |->
                   ((o_kreq.round == 2'd0) ? (!kreq_wino_s2_r || (kreq_round_r == 2'd3)) :
                    (kreq_wino_s2_r && (kreq_round_r == o_kreq.round - 2'd1))));
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   o_step_valid && !o_step.idle && sc.wino_s2 && !o_step.add |->
                   o_step.round == 2'd0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   o_kreq_valid && kc.wino_s2 |-> (o_kreq.tap == 4'd0) && (k_sub_r < 4'd4));
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   o_step_valid && sc.wino_s2 |-> s_sub_r < 4'd4);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   o_step_valid && (sc.mode == MODE_WINO4) |-> o_step.round <= 2'd2);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   o_kreq_valid && (kc.mode == MODE_WINO4) |-> o_kreq.round <= 2'd2);
`endif

  // Sparse passes start at even input blocks, and dense steps and requests name no pair
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   o_step_valid && sc.sparse |-> !st.ib0[0] && !s_ib_r[0] && (o_step.round == 2'd0));
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   o_kreq_valid && kc.sparse |-> !kt.ib0[0] && !k_ib_r[0] &&
                   (o_kreq.tap == 4'd0) && (o_kreq.round == 2'd0));
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   o_step_valid && !o_step.sparse |-> (o_step.pair_mask == '0) &&
                   (o_step.pair_base == '0));
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   o_kreq_valid && !o_kreq.sparse |-> o_kreq.pair_mask == '0);

  // Steps of a buffer only after its job, and the array never runs ahead of the retire count
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   o_step_valid && !o_step.idle |-> busy_r[o_step.buffer]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_retire_valid && i_retire_task_last |-> tasks_out_r != 0 || task_done);

endmodule
