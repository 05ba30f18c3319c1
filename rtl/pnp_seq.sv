// Tiler, sequencer and scoreboard

module pnp_seq
  import pnp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_desc_valid,
    input desc_t i_desc,
    input idx_t i_desc_idx,
    output logic o_desc_ready,
    output logic o_desc_done_valid,
    output idx_t o_desc_done_idx,
    output logic o_inval_valid,
    output idx_t o_inval_idx,
    output inval_e o_inval_code,
    input logic i_abort,
    input logic i_drop_valid,
    input idx_t i_drop_idx,
    input idx_t i_cons_idx,
    input idx_t i_ring_mask,
    input logic i_clear,
    output logic o_idle,
    output logic o_load_valid,
    output dma_task_t o_load,
    input logic i_load_ready,
    input logic i_load_done_valid,
    input slot_e i_load_done_slot,
    output logic o_store_valid,
    output dma_task_t o_store,
    input logic i_store_ready,
    input logic i_store_read_done_valid,
    input slot_e i_store_read_done_slot,
    input logic i_store_done_valid,
    input idx_t i_store_done_idx,
    input logic i_store_done_last,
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
    input logic i_job_done_valid,
    // Only the release flags and halves of a finished job are used
    /* verilator lint_off UNUSEDSIGNAL */
    input job_t i_job_done,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic o_stall_load,
    output logic o_stall_store
);

  import pnp_seq_pkg::*;

  localparam int unsigned LOAD_DEPTH = 4;
  localparam int unsigned STORE_DEPTH = 2;
  localparam int unsigned TASK_DEPTH = 4;
  localparam int unsigned RETIRE_DEPTH = 8;
  localparam int unsigned PENDING_W = 8;

  typedef enum logic [2:0] {
    A_IDLE,
    A_CHECK,
    A_CROSS,
    A_WAIT,
    A_INVAL
  } accept_state_e;

  // Compute task release list
  typedef struct packed {
    logic in_last;
    logic in_half;
    logic wgt_last;
    logic wgt_half;
  } release_t;

  // Layers in flight, oldest first
  typedef struct packed {
    logic   valid;
    logic   done;
    idx_t   idx;
    spans_t spans;
  } layer_t;

  drop_t drop_ctl;

  // Slot states and extents
  // Only the monitors read the weight and parameter entries, whose extents stay zero.
  /* verilator lint_off UNUSEDSIGNAL */
  slot_state_e [SLOTS-1:0] slot_state;
  spad_addr_t [SLOTS-1:0] slot_lo_r;
  spad_addr_t [SLOTS-1:0] slot_hi_r;
  /* verilator lint_on UNUSEDSIGNAL */

  layer_t [LAYERS-1:0] layer_r;
  layer_cfg_t [LAYERS-1:0] cfg_tab_r;
  desc_t [LAYERS-1:0] desc_tab_r;
  tag_t layer_wr_r;
  tag_t layer_rd_r;
  logic [TAG_W:0] layer_count_r;

  accept_state_e acc_state_r;
  logic [TAG_W:0] cross_idx_r;
  logic cross_hit_r;

  logic [PENDING_W-1:0] loads_out_r;
  logic [PENDING_W-1:0] reads_out_r;
  logic [PENDING_W-1:0] stores_out_r;
  logic [PENDING_W-1:0] jobs_out_r;

  // Descriptor checks
  logic check_ready;
  logic check_done;
  logic check_ok;
  inval_e check_code;
  idx_t check_idx;
  desc_t check_desc;
  layer_cfg_t check_cfg;
  logic held_dropped;

  // Accept nothing while in reset
  assign o_desc_ready = i_rst_n && check_ready && (acc_state_r == A_IDLE);

  // Register the descriptor and the store completions at the border, because
  // both arrive late from their units. The check starts a cycle after the
  // handshake, and a completion counts a cycle after the DMA reports it.
  logic  desc_take_r;
  desc_t desc_in_r;
  idx_t  desc_idx_in_r;
  logic  store_done_valid_r;
  idx_t  store_done_idx_r;
  logic  store_done_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      desc_take_r <= 1'b0;
      store_done_valid_r <= 1'b0;
    end else begin
      desc_take_r <= i_desc_valid && o_desc_ready;
      store_done_valid_r <= i_store_done_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    desc_in_r <= i_desc;
    desc_idx_in_r <= i_desc_idx;
    store_done_idx_r <= i_store_done_idx;
    store_done_last_r <= i_store_done_last;
  end

  pnp_seq_check u_check (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_valid(desc_take_r),
      .i_desc(desc_in_r),
      .i_desc_idx(desc_idx_in_r),
      .o_ready(check_ready),
      .o_done(check_done),
      .o_ok(check_ok),
      .o_code(check_code),
      .o_desc_idx(check_idx),
      .o_desc(check_desc),
      .o_cfg(check_cfg)
  );

  // Drop rule

  assign drop_ctl.abort_all = i_abort;
  assign drop_ctl.drop_valid = i_drop_valid;
  assign drop_ctl.drop_idx = i_drop_idx;
  assign drop_ctl.cons_idx = i_cons_idx;
  assign drop_ctl.ring_mask = i_ring_mask;
  assign held_dropped = is_dropped(drop_ctl, check_idx);

  // Cross-layer overlap
  logic cross_hit;
  tag_t cross_tag;

  // Scan the table by entry number. A scan from its head would skip a layer
  // whenever the head moves because a layer completes during the scan.
  assign cross_tag = TAG_W'(cross_idx_r);
  always_comb begin
    cross_hit = 1'b0;
    for (int a = 0; a < SPANS; a++) begin
      for (int b = 0; b < SPANS; b++) begin
        cross_hit |= span_overlap(check_cfg.spans[a], layer_r[cross_tag].spans[b]);
      end
    end
    cross_hit &= layer_r[cross_tag].valid;
  end

  // Tiler
  logic comp_open;
  serial_t comp_open_serial;
  logic finish_open;
  logic tiler_busy;
  logic tiler_start;
  logic tiler_stop;
  logic tl_load_valid;
  qtask_t tl_load;
  logic tl_store_valid;
  qtask_t tl_store;
  logic tl_task_valid;
  ctask_t tl_task;
  logic lq_ready;
  logic sq_ready;
  logic cq_ready;
  tag_t tiler_tag_r;

  assign tiler_start = (acc_state_r == A_WAIT) && !held_dropped && !tiler_busy &&
      (layer_count_r != (TAG_W + 1)'(LAYERS)) && (!cross_hit_r || (layer_count_r == 0));
  assign tiler_stop = is_dropped(drop_ctl, cfg_tab_r[tiler_tag_r].desc_idx);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      acc_state_r <= A_IDLE;
      cross_idx_r <= '0;
      cross_hit_r <= 1'b0;
      tiler_tag_r <= '0;
    end else begin
      unique case (acc_state_r)
        A_IDLE: begin
          if (i_desc_valid && o_desc_ready) acc_state_r <= A_CHECK;
        end
        A_CHECK: begin
          if (check_done) begin
            cross_idx_r <= '0;
            cross_hit_r <= 1'b0;
            acc_state_r <= check_ok ? A_CROSS : A_INVAL;
          end
        end
        A_CROSS: begin
          cross_hit_r <= cross_hit_r || cross_hit;
          cross_idx_r <= cross_idx_r + 1'b1;
          if (cross_idx_r == (TAG_W + 1)'(LAYERS - 1)) acc_state_r <= A_WAIT;
        end
        A_WAIT: begin
          if (held_dropped) begin
            acc_state_r <= A_IDLE;
          end else if (tiler_start) begin
            tiler_tag_r <= layer_wr_r;
            acc_state_r <= A_IDLE;
          end
        end
        A_INVAL: acc_state_r <= A_IDLE;
        default: acc_state_r <= A_IDLE;
      endcase
    end
  end

  // Suppress failures of dropped descriptors
  assign o_inval_valid = (acc_state_r == A_INVAL) && !held_dropped;
  assign o_inval_idx   = check_idx;
  assign o_inval_code  = check_code;

  pnp_seq_tiler u_tiler (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_start(tiler_start),
      .i_cfg(check_cfg),
      .i_desc(check_desc),
      .i_tag(layer_wr_r),
      .i_stop(tiler_stop),
      .i_open(finish_open),
      .i_open_serial(comp_open_serial),
      .o_busy(tiler_busy),
      .o_load_valid(tl_load_valid),
      .o_load(tl_load),
      .i_load_ready(lq_ready),
      .o_store_valid(tl_store_valid),
      .o_store(tl_store),
      .i_store_ready(sq_ready),
      .o_task_valid(tl_task_valid),
      .o_task(tl_task),
      .i_task_ready(cq_ready)
  );

  // Task queues
  logic   lq_empty;
  logic   lq_full;
  logic   sq_empty;
  logic   sq_full;
  logic   cq_empty;
  logic   cq_full;
  logic   lq_valid;
  qtask_t lq_head;
  logic   lq_pop;
  logic   sq_valid;
  // Stores carry no accumulation, so their serial and flag go unused
  /* verilator lint_off UNUSEDSIGNAL */
  qtask_t sq_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   sq_pop;
  logic   cq_valid;
  ctask_t cq_head;
  logic   cq_pop;

  pnp_fifo #(
      .WIDTH($bits(qtask_t)),
      .DEPTH(LOAD_DEPTH)
  ) u_load_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_push (tl_load_valid && lq_ready),
      .i_data (tl_load),
      .i_pop  (lq_pop),
      .o_data (lq_head),
      .o_empty(lq_empty),
      .o_full (lq_full),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign lq_ready = !lq_full;
  assign lq_valid = !lq_empty;

  pnp_fifo #(
      .WIDTH($bits(qtask_t)),
      .DEPTH(STORE_DEPTH)
  ) u_store_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_push (tl_store_valid && sq_ready),
      .i_data (tl_store),
      .i_pop  (sq_pop),
      .o_data (sq_head),
      .o_empty(sq_empty),
      .o_full (sq_full),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign sq_ready = !sq_full;
  assign sq_valid = !sq_empty;

  pnp_fifo #(
      .WIDTH($bits(ctask_t)),
      .DEPTH(TASK_DEPTH)
  ) u_task_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_push (tl_task_valid && cq_ready),
      .i_data (tl_task),
      .i_pop  (cq_pop),
      .o_data (cq_head),
      .o_empty(cq_empty),
      .o_full (cq_full),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign cq_ready = !cq_full;
  assign cq_valid = !cq_empty;

  // Compute sequencer
  logic comp_ready;
  logic comp_wait_buffer;
  logic comp_idle;
  logic comp_open_job;
  logic rq_empty;
  logic rq_full;
  logic rq_ready;
  logic rq_valid;
  release_t rq_head;
  release_t rq_push;

  // Hold the queue heads of dropped descriptors. Only the open accumulation may finish.
  logic lq_dropped;
  logic lq_issue;
  logic sq_dropped;
  logic cq_dropped;
  logic cq_issue;
  logic cq_wait_load;
  logic cq_wait_out;
  slot_e cq_out_slot;
  logic load_grant;
  logic store_grant;
  logic task_grant;
  logic retire_fire;

  // Finish a begun accumulation only on a drop. An abort ends it at once, because
  // the DMA takes no load while the abort runs.
  assign finish_open = comp_open && !i_abort;

  assign lq_dropped = lq_valid && is_dropped(drop_ctl, lq_head.work.desc_idx);
  assign lq_issue = lq_valid && (!lq_dropped ||
      (lq_head.cont && finish_open && (lq_head.serial == comp_open_serial)));
  // Offer nothing in the clear cycle, because the queues still hold the aborted tasks
  assign o_load_valid = lq_issue && load_grant && !i_clear;
  assign o_load = lq_head.work;
  assign lq_pop = o_load_valid && i_load_ready;

  assign sq_dropped = sq_valid && is_dropped(drop_ctl, sq_head.work.desc_idx);
  assign o_store_valid = sq_valid && !sq_dropped && store_grant && !i_clear;
  assign o_store = sq_head.work;
  assign sq_pop = o_store_valid && i_store_ready;

  assign cq_out_slot = cq_head.out_half ? SLOT_OUT1 : SLOT_OUT0;
  assign cq_dropped = cq_valid && is_dropped(drop_ctl, cq_head.desc_idx);
  assign cq_issue = cq_valid && (!cq_dropped ||
      (!cq_head.acc_first && finish_open && (cq_head.serial == comp_open_serial)));
  assign cq_pop = task_grant && comp_ready && rq_ready;

  // Register finished jobs at the port. Their slots are released a cycle later,
  // which only holds the next user of a slot one cycle longer.
  logic done_valid_r;
  logic done_out_last_r;
  logic done_out_half_r;
  logic done_res_last_r;
  logic done_res_half_r;
  logic done_par_last_r;
  logic done_par_half_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      done_valid_r <= 1'b0;
      done_out_last_r <= 1'b0;
      done_out_half_r <= 1'b0;
      done_res_last_r <= 1'b0;
      done_res_half_r <= 1'b0;
      done_par_last_r <= 1'b0;
      done_par_half_r <= 1'b0;
    end else begin
      done_valid_r <= i_job_done_valid;
      done_out_last_r <= i_job_done.out_last;
      done_out_half_r <= i_job_done.out_half;
      done_res_last_r <= i_job_done.res_last;
      done_res_half_r <= i_job_done.res_half;
      done_par_last_r <= i_job_done.par_last;
      done_par_half_r <= i_job_done.par_half;
    end
  end

  pnp_seq_sb u_sb (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_load_valid(lq_issue),
      .i_load_slot(lq_head.work.slot),
      .i_load_ready(i_load_ready && !i_clear),
      .o_load_grant(load_grant),
      .i_store_valid(sq_valid && !sq_dropped),
      .i_store_slot(sq_head.work.slot),
      .i_store_ready(i_store_ready && !i_clear),
      .o_store_grant(store_grant),
      .i_task_valid(cq_issue),
      .i_task_in_first(cq_head.in_first),
      .i_task_in_half(cq_head.in_half),
      .i_task_wgt_first(cq_head.wgt_first),
      .i_task_wgt_half(cq_head.wgt_half),
      .i_task_res_first(cq_head.res_first),
      .i_task_res_half(cq_head.res_half),
      .i_task_par_first(cq_head.par_first),
      .i_task_par_half(cq_head.par_half),
      .i_task_out_first(cq_head.out_first),
      .i_task_out_half(cq_head.out_half),
      .i_task_ready(comp_ready && rq_ready),
      .o_task_grant(task_grant),
      .o_task_wait_load(cq_wait_load),
      .o_task_wait_out(cq_wait_out),
      .i_load_done_valid(i_load_done_valid),
      .i_load_done_slot(i_load_done_slot),
      .i_read_done_valid(i_store_read_done_valid),
      .i_read_done_slot(i_store_read_done_slot),
      .i_retire_valid(retire_fire),
      .i_retire_in_last(rq_head.in_last),
      .i_retire_in_half(rq_head.in_half),
      .i_retire_wgt_last(rq_head.wgt_last),
      .i_retire_wgt_half(rq_head.wgt_half),
      .i_job_valid(done_valid_r),
      .i_job_out_last(done_out_last_r),
      .i_job_out_half(done_out_half_r),
      .i_job_res_last(done_res_last_r),
      .i_job_res_half(done_res_half_r),
      .i_job_par_last(done_par_last_r),
      .i_job_par_half(done_par_half_r),
      .o_slot_state(slot_state)
  );

  pnp_seq_comp u_comp (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_cfg(cfg_tab_r),
      .i_desc(desc_tab_r),
      .i_task_valid(cq_pop),
      .i_task(cq_head),
      .o_task_ready(comp_ready),
      .o_kreq_valid(o_kreq_valid),
      .o_kreq(o_kreq),
      .i_kreq_ready(i_kreq_ready),
      .i_kset_full(i_kset_full),
      .o_step_valid(o_step_valid),
      .o_step(o_step),
      .i_step_ready(i_step_ready),
      .i_retire_valid(i_retire_valid),
      .i_retire_task_last(i_retire_task_last),
      .o_job_valid(o_job_valid),
      .o_job(o_job),
      .i_job_ready(i_job_ready),
      .i_drained_valid(i_drained_valid),
      .i_drained_buf(i_drained_buf),
      .o_open(comp_open),
      .o_open_serial(comp_open_serial),
      .o_wait_buffer(comp_wait_buffer),
      .o_open_job(comp_open_job),
      .o_idle(comp_idle)
  );

  // Queue releases for the retire
  assign rq_push.in_last  = cq_head.in_last;
  assign rq_push.in_half  = cq_head.in_half;
  assign rq_push.wgt_last = cq_head.wgt_last;
  assign rq_push.wgt_half = cq_head.wgt_half;

  pnp_fifo #(
      .WIDTH($bits(release_t)),
      .DEPTH(RETIRE_DEPTH)
  ) u_retire_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_push (cq_pop),
      .i_data (rq_push),
      .i_pop  (retire_fire),
      .o_data (rq_head),
      .o_empty(rq_empty),
      .o_full (rq_full),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign rq_ready = !rq_full;
  assign rq_valid = !rq_empty;

  assign retire_fire = i_retire_valid && i_retire_task_last && rq_valid;

  // Track slot extents
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      slot_lo_r <= '0;
      slot_hi_r <= '0;
    end else begin
      if (lq_pop && (int'(lq_head.work.slot) < SLOTS)) begin
        if (lq_head.work.kind == TASK_LOAD_ACT) begin
          slot_lo_r[lq_head.work.slot] <= lq_head.work.sp.base;
          slot_hi_r[lq_head.work.slot] <= lq_head.work.sp.base +
              ((lq_head.work.slot inside {SLOT_RES0, SLOT_RES1}) ?
               cfg_tab_r[lq_head.tag].res_ext : cfg_tab_r[lq_head.tag].in_ext);
        end else begin
          slot_lo_r[lq_head.work.slot] <= '0;
          slot_hi_r[lq_head.work.slot] <= '0;
        end
      end
      if (cq_pop && cq_head.out_first) begin
        slot_lo_r[cq_out_slot] <= desc_tab_r[cq_head.tag].out_base[cq_head.out_half];
        slot_hi_r[cq_out_slot] <= desc_tab_r[cq_head.tag].out_base[cq_head.out_half] +
            cfg_tab_r[cq_head.tag].out_ext;
      end
    end
  end

  // Complete layers in ring order
  logic head_done;

  assign head_done = layer_r[layer_rd_r].valid && layer_r[layer_rd_r].done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      layer_r <= '0;
      cfg_tab_r <= '0;
      desc_tab_r <= '0;
      layer_wr_r <= '0;
      layer_rd_r <= '0;
      layer_count_r <= '0;
    end else begin
      if (tiler_start) begin
        layer_r[layer_wr_r].valid <= 1'b1;
        layer_r[layer_wr_r].done <= 1'b0;
        layer_r[layer_wr_r].idx <= check_idx;
        layer_r[layer_wr_r].spans <= check_cfg.spans;
        cfg_tab_r[layer_wr_r] <= check_cfg;
        desc_tab_r[layer_wr_r] <= check_desc;
        layer_wr_r <= layer_wr_r + 1'b1;
      end
      if (store_done_valid_r && store_done_last_r) begin
        for (int n = 0; n < LAYERS; n++) begin
          if (layer_r[n].valid && (layer_r[n].idx == store_done_idx_r)) layer_r[n].done <= 1'b1;
        end
      end
      if (head_done) begin
        layer_r[layer_rd_r].valid <= 1'b0;
        layer_rd_r <= layer_rd_r + 1'b1;
      end
      layer_count_r <= layer_count_r + (TAG_W + 1)'(tiler_start) - (TAG_W + 1)'(head_done);
    end
  end

  assign o_desc_done_valid = head_done;
  assign o_desc_done_idx   = layer_r[layer_rd_r].idx;

  // Count work handed out
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      loads_out_r  <= '0;
      reads_out_r  <= '0;
      stores_out_r <= '0;
      jobs_out_r   <= '0;
    end else begin
      loads_out_r <= loads_out_r + PENDING_W'(lq_pop) - PENDING_W'(i_load_done_valid);
      reads_out_r <= reads_out_r + PENDING_W'(sq_pop) - PENDING_W'(i_store_read_done_valid);
      stores_out_r <= stores_out_r + PENDING_W'(sq_pop) - PENDING_W'(store_done_valid_r);
      jobs_out_r <= jobs_out_r + PENDING_W'(o_job_valid && i_job_ready) - PENDING_W'(done_valid_r);
    end
  end

  // Leave the drain job of an aborted accumulation to the clear, because its buffer never fills
  logic open_job_left;
  assign open_job_left = i_abort && comp_open_job;

  // Report idle
  assign o_idle = (acc_state_r == A_IDLE || (acc_state_r == A_WAIT && held_dropped)) &&
      check_ready && !tiler_busy && !(lq_valid && lq_issue) && !(sq_valid && !sq_dropped) &&
      !(cq_valid && cq_issue) && comp_idle && (!comp_open_job || i_abort) && !rq_valid &&
      (loads_out_r == 0) && (reads_out_r == 0) && (stores_out_r == 0) &&
      (jobs_out_r == PENDING_W'(open_job_left)) && !head_done;

  // Stall counters
  assign o_stall_load = cq_issue && cq_wait_load;
  assign o_stall_store = (cq_issue && !cq_wait_load && cq_wait_out) || comp_wait_buffer;

  // Check release lists
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_retire_valid && i_retire_task_last |-> rq_valid);

  // Check slot extents
  for (genvar a = 0; a < int'(SLOT_WGT0); a++) begin : g_extent
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                     (slot_state[a] != SLOT_FREE) |-> (slot_lo_r[a] <= slot_hi_r[a]));
    for (genvar b = a + 1; b < int'(SLOT_WGT0); b++) begin : g_pair
      assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                       (slot_state[a] != SLOT_FREE) && (slot_state[b] != SLOT_FREE) &&
                       (slot_state[a] != SLOT_DMA || slot_lo_r[a] != 0 || slot_hi_r[a] != 0) |->
                       (slot_hi_r[a] < slot_lo_r[b]) || (slot_hi_r[b] < slot_lo_r[a]));
    end
  end

`ifndef SYNTHESIS
  // Check cross-layer starts
  logic start_overlap;

  always_comb begin
    start_overlap = 1'b0;
    for (int n = 0; n < LAYERS; n++) begin
      for (int a = 0; a < SPANS; a++) begin
        for (int b = 0; b < SPANS; b++) begin
          start_overlap |= layer_r[n].valid &&
              span_overlap(check_cfg.spans[a], layer_r[n].spans[b]);
        end
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   tiler_start |-> !start_overlap || (layer_count_r == 0));
`endif

  // Check DMA queue handshakes
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear || i_abort || i_drop_valid)
                   o_load_valid && !i_load_ready |=> o_load_valid && $stable(
      o_load
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear || i_abort || i_drop_valid)
                   o_store_valid && !i_store_ready |=> o_store_valid && $stable(
      o_store
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_desc_done_valid |=> !o_desc_done_valid || layer_r[layer_rd_r].done);

`ifndef SYNTHESIS
  // Check an abort offers nothing
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_abort |-> !o_load_valid && !o_store_valid);

  // Check no load is stranded
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_abort && cq_issue && cq_wait_load |-> (loads_out_r != 0));
`endif

endmodule
