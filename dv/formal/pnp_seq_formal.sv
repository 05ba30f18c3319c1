// Sequencer formal harness

module pnp_seq_formal
  import pnp_pkg::*;
#(
    // Nonzero bounds every answer of the neighbours and checks the layer bound
    parameter int unsigned PROGRESS = 0,
    // A bounded neighbour answers within this many cycles
    parameter int unsigned ENV_WAIT = 2,
    // Cycles a started layer may go without a handshake of the sequencer
    parameter int unsigned STALL_BOUND = 16,
    // Cover points of the early or the late part of a layer
    parameter int unsigned COVER_SET = 0,
    // Nonzero runs one fixed layer with neighbours that answer at once
    parameter int unsigned PREFIX = 0,
    parameter int unsigned SHAPE_MODE = 1,
    parameter int unsigned SHAPE_IN_W = 4,
    parameter int unsigned SHAPE_IN_H = 3,
    parameter int unsigned SHAPE_IN_C = 16,
    parameter int unsigned SHAPE_OUT_C = 8,
    parameter int unsigned SHAPE_BAND = 1,
    parameter int unsigned SHAPE_BLOCKS = 1,
    parameter bit SHAPE_PAD = 1'b1,
    parameter bit SHAPE_RES = 1'b1,
    parameter bit SHAPE_STREAM = 1'b0,
    parameter bit SHAPE_KEEP = 1'b0,
    parameter bit SHAPE_STRIDE2 = 1'b0,
    parameter bit SHAPE_SPARSE = 1'b0
) (
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_desc_valid,
    input desc_t i_desc,
    input logic  i_abort_go,
    input logic  i_load_ready,
    input logic  i_load_pop,
    input logic  i_store_ready,
    input logic  i_read_pop,
    input logic  i_write_pop,
    input logic  i_kreq_take,
    input logic  i_kset_load,
    input logic  i_kset_free,
    input logic  i_step_take,
    input logic  i_retire_pop,
    input logic  i_drain_pop,
    input logic  i_job_take,
    input logic  i_post_pop
);

  localparam int unsigned WAIT_W = 8;
  localparam int unsigned RING_MASK = 3;

  typedef struct packed {
    logic out_half;
    logic res_half;
    logic par_half;
    logic out_last;
    logic res_last;
    logic par_last;
  } job_marks_t;

  typedef struct packed {
    slot_e slot;
    idx_t  idx;
    logic  last;
  } store_entry_t;

  typedef struct packed {
    logic task_last;
    logic acc_last;
    logic buffer;
  } retire_entry_t;

  typedef enum logic [1:0] {
    K_EMPTY,
    K_LOADING,
    K_FULL
  } kernel_state_e;

  // Unit under proof
  logic desc_ready;
  logic desc_done_valid;
  idx_t desc_done_idx;
  logic inval_valid;
  idx_t inval_idx;
  inval_e inval_code;
  logic abort_r;
  logic drop_r;
  idx_t drop_idx_r;
  idx_t cons_r;
  logic clear_r;
  logic idle;
  logic load_valid;
  dma_task_t load;
  logic load_done_valid;
  slot_e load_done_slot;
  logic store_valid;
  dma_task_t store;
  logic store_read_done_valid;
  slot_e store_read_done_slot;
  logic store_done_valid;
  idx_t store_done_idx;
  logic store_done_last;
  logic kreq_valid;
  kreq_t kreq;
  logic kreq_ready;
  logic kset_full;
  logic step_valid;
  step_t step;
  logic step_ready;
  logic retire_valid;
  logic retire_task_last;
  logic job_valid;
  job_t job;
  logic job_ready;
  logic drained_valid;
  logic drained_buf;
  logic job_done_valid;
  job_t job_done;
  logic stall_load;
  logic stall_store;
  idx_t next_idx_r;
  logic load_ready;
  logic store_ready;

  pnp_seq u_dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_desc_valid(i_desc_valid),
      .i_desc(i_desc),
      .i_desc_idx(next_idx_r),
      .o_desc_ready(desc_ready),
      .o_desc_done_valid(desc_done_valid),
      .o_desc_done_idx(desc_done_idx),
      .o_inval_valid(inval_valid),
      .o_inval_idx(inval_idx),
      .o_inval_code(inval_code),
      .i_abort(abort_r),
      .i_drop_valid(drop_r),
      .i_drop_idx(drop_idx_r),
      .i_cons_idx(cons_r),
      .i_ring_mask(idx_t'(RING_MASK)),
      .i_clear(clear_r),
      .o_idle(idle),
      .o_load_valid(load_valid),
      .o_load(load),
      .i_load_ready(load_ready),
      .i_load_done_valid(load_done_valid),
      .i_load_done_slot(load_done_slot),
      .o_store_valid(store_valid),
      .o_store(store),
      .i_store_ready(store_ready),
      .i_store_read_done_valid(store_read_done_valid),
      .i_store_read_done_slot(store_read_done_slot),
      .i_store_done_valid(store_done_valid),
      .i_store_done_idx(store_done_idx),
      .i_store_done_last(store_done_last),
      .o_kreq_valid(kreq_valid),
      .o_kreq(kreq),
      .i_kreq_ready(kreq_ready),
      .i_kset_full(kset_full),
      .o_step_valid(step_valid),
      .o_step(step),
      .i_step_ready(step_ready),
      .i_retire_valid(retire_valid),
      .i_retire_task_last(retire_task_last),
      .o_job_valid(job_valid),
      .o_job(job),
      .i_job_ready(job_ready),
      .i_drained_valid(drained_valid),
      .i_drained_buf(drained_buf),
      .i_job_done_valid(job_done_valid),
      .i_job_done(job_done),
      .o_stall_load(stall_load),
      .o_stall_store(stall_store)
  );

  // DMA model: loads, then store reads and store writes, each in order. A task
  // handed over in the clear cycle is dropped, because the DMA is held in reset then.
  logic load_empty;
  logic load_full;
  logic [$bits(slot_e)-1:0] load_head;
  logic read_empty;
  logic read_full;
  store_entry_t read_head;
  logic write_empty;
  logic write_full;
  store_entry_t write_head;
  store_entry_t store_entry;

  assign store_entry.slot = store.slot;
  assign store_entry.idx = store.desc_idx;
  assign store_entry.last = store.desc_last;

  assign load_ready = i_load_ready && !load_full;
  assign store_ready = i_store_ready && !read_full;
  assign load_done_valid = !load_empty && i_load_pop;
  assign load_done_slot = slot_e'(load_head);
  assign store_read_done_valid = !read_empty && i_read_pop && !write_full;
  assign store_read_done_slot = read_head.slot;
  assign store_done_valid = !write_empty && i_write_pop;
  assign store_done_idx = write_head.idx;
  assign store_done_last = write_head.last;

  pnp_fifo #(
      .WIDTH($bits(slot_e)),
      .DEPTH(4)
  ) u_load_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (load_valid && load_ready && !clear_r),
      .i_data (load.slot),
      .i_pop  (load_done_valid),
      .o_data (load_head),
      .o_empty(load_empty),
      .o_full (load_full),
      .o_count()
  );

  pnp_fifo #(
      .WIDTH($bits(store_entry_t)),
      .DEPTH(2)
  ) u_read_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (store_valid && store_ready && !clear_r),
      .i_data (store_entry),
      .i_pop  (store_read_done_valid),
      .o_data (read_head),
      .o_empty(read_empty),
      .o_full (read_full),
      .o_count()
  );

  pnp_fifo #(
      .WIDTH($bits(store_entry_t)),
      .DEPTH(2)
  ) u_write_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (store_read_done_valid),
      .i_data (read_head),
      .i_pop  (store_done_valid),
      .o_data (write_head),
      .o_empty(write_empty),
      .o_full (write_full),
      .o_count()
  );

  // Kernel transform model: one shadow weight set
  kernel_state_e kernel_r;
  logic swapped_r;

  assign kreq_ready = (kernel_r == K_EMPTY) && i_kreq_take;
  assign kset_full  = (kernel_r == K_FULL);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear_r) begin
      kernel_r  <= K_EMPTY;
      swapped_r <= 1'b0;
    end else begin
      unique case (kernel_r)
        K_EMPTY: if (kreq_valid && kreq_ready) kernel_r <= K_LOADING;
        K_LOADING: begin
          if (i_kset_load) begin
            kernel_r  <= K_FULL;
            swapped_r <= 1'b0;
          end
        end
        K_FULL:  if (swapped_r && i_kset_free) kernel_r <= K_EMPTY;
        default: kernel_r <= K_EMPTY;
      endcase
      if (step_valid && step_ready && step.swap) swapped_r <= 1'b1;
    end
  end

  // Array model: steps retire in order, accumulations drain, jobs finish in order
  logic retire_empty;
  logic retire_full;
  retire_entry_t retire_head;
  retire_entry_t retire_entry;
  logic drain_empty;
  logic drain_full;
  logic drain_head;
  logic post_empty;
  logic post_full;
  job_marks_t post_head;
  job_marks_t [1:0] buffer_job_r;
  job_marks_t job_entry;

  assign retire_entry.task_last = step.task_last;
  assign retire_entry.acc_last = step.acc_last;
  assign retire_entry.buffer = step.buffer;

  assign step_ready = i_step_take && !retire_full;
  assign retire_valid = !retire_empty && i_retire_pop && !(retire_head.acc_last && drain_full);
  assign retire_task_last = retire_valid && retire_head.task_last;
  assign drained_valid = !drain_empty && i_drain_pop && !post_full;
  assign drained_buf = drain_head;
  assign job_ready = i_job_take;
  assign job_done_valid = !post_empty && i_post_pop;

  assign job_entry.out_half = job.out_half;
  assign job_entry.res_half = job.res_half;
  assign job_entry.par_half = job.par_half;
  assign job_entry.out_last = job.out_last;
  assign job_entry.res_last = job.res_last;
  assign job_entry.par_last = job.par_last;

  always_comb begin
    job_done = '0;
    job_done.out_half = post_head.out_half;
    job_done.res_half = post_head.res_half;
    job_done.par_half = post_head.par_half;
    job_done.out_last = post_head.out_last;
    job_done.res_last = post_head.res_last;
    job_done.par_last = post_head.par_last;
  end

  always_ff @(posedge i_clk) begin
    if (job_valid && job_ready) buffer_job_r[job.buffer] <= job_entry;
  end

  pnp_fifo #(
      .WIDTH($bits(retire_entry_t)),
      .DEPTH(4)
  ) u_retire_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(clear_r),
      .i_push (step_valid && step_ready),
      .i_data (retire_entry),
      .i_pop  (retire_valid),
      .o_data (retire_head),
      .o_empty(retire_empty),
      .o_full (retire_full),
      .o_count()
  );

  pnp_fifo #(
      .WIDTH(1),
      .DEPTH(2)
  ) u_drain_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(clear_r),
      .i_push (retire_valid && retire_head.acc_last),
      .i_data (retire_head.buffer),
      .i_pop  (drained_valid),
      .o_data (drain_head),
      .o_empty(drain_empty),
      .o_full (drain_full),
      .o_count()
  );

  pnp_fifo #(
      .WIDTH($bits(job_marks_t)),
      .DEPTH(2)
  ) u_post_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(clear_r),
      .i_push (drained_valid),
      .i_data (buffer_job_r[drain_head]),
      .i_pop  (job_done_valid),
      .o_data (post_head),
      .o_empty(post_empty),
      .o_full (post_full),
      .o_count()
  );

  // Command processor model: ring order, drop after an invalid descriptor, abort
  logic env_idle;
  logic idle_r;

  assign env_idle = idle && load_empty && read_empty && write_empty && retire_empty &&
      drain_empty && post_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_r <= 1'b0;
      drop_r <= 1'b0;
      drop_idx_r <= '0;
      cons_r <= '0;
      clear_r <= 1'b0;
      next_idx_r <= '0;
      idle_r <= 1'b0;
    end else begin
      idle_r  <= env_idle;
      clear_r <= 1'b0;
      if (i_desc_valid && desc_ready) next_idx_r <= (next_idx_r + 1'b1) & idx_t'(RING_MASK);
      if (desc_done_valid) cons_r <= (cons_r + 1'b1) & idx_t'(RING_MASK);
      if (inval_valid && !drop_r) begin
        drop_r <= 1'b1;
        drop_idx_r <= inval_idx;
      end
      if (i_abort_go && !abort_r) abort_r <= 1'b1;

      // End the abort or the error halt once everything has drained
      if ((abort_r || drop_r) && env_idle && idle_r && !clear_r) begin
        abort_r <= 1'b0;
        drop_r  <= 1'b0;
        clear_r <= 1'b1;
        if (abort_r) begin
          cons_r <= next_idx_r;
        end else begin
          cons_r <= drop_idx_r;
          next_idx_r <= drop_idx_r;
        end
      end
    end
  end

  // Waits of the neighbours
  logic [WAIT_W-1:0] load_wait_r;
  logic [WAIT_W-1:0] store_wait_r;
  logic [WAIT_W-1:0] fifo_wait_r;
  logic [WAIT_W-1:0] kernel_wait_r;
  logic [WAIT_W-1:0] array_wait_r;
  logic [WAIT_W-1:0] stall_r;
  logic activity;
  // The proof starts from the declared value, so that reset is asserted in its first cycle
  /* verilator lint_off PROCASSINIT */
  logic init_r = 1'b1;
  /* verilator lint_on PROCASSINIT */
  logic offer_r;
  post_cfg_t post_rest;

  // Only the residual flag of the post-processing settings is free
  always_comb begin
    post_rest = i_desc.post;
    post_rest.res_en = 1'b0;
  end

  desc_t offer_desc_r;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (!i_rst_n) begin
      load_wait_r <= '0;
      store_wait_r <= '0;
      fifo_wait_r <= '0;
      kernel_wait_r <= '0;
      array_wait_r <= '0;
      stall_r <= '0;
      offer_r <= 1'b0;
    end else begin
      load_wait_r <= (load_valid && !load_ready) ? load_wait_r + 1'b1 : '0;
      store_wait_r <= (store_valid && !store_ready) ? store_wait_r + 1'b1 : '0;
      fifo_wait_r <= ((!load_empty && !load_done_valid) || (!read_empty && !store_read_done_valid) ||
                      (!write_empty && !store_done_valid)) ? fifo_wait_r + 1'b1 : '0;
      kernel_wait_r <= ((kreq_valid && (kernel_r == K_EMPTY) && !kreq_ready) ||
                        (kernel_r == K_LOADING) || (kernel_r == K_FULL && swapped_r)) ?
          kernel_wait_r + 1'b1 : '0;
      array_wait_r <= ((step_valid && !step_ready) || (job_valid && !job_ready) ||
                       (!retire_empty && !retire_valid) || (!drain_empty && !drained_valid) ||
                       (!post_empty && !job_done_valid)) ? array_wait_r + 1'b1 : '0;
      stall_r <= ((u_dut.layer_count_r != 0) && !abort_r && !drop_r && !activity) ?
          stall_r + 1'b1 : '0;
      offer_r <= i_desc_valid && !desc_ready;
    end
    offer_desc_r <= i_desc;
  end

  // Fixed layer of the prefix run, offered again and again
  desc_t shape_desc;

  pnp_seq_shape #(
      .MODE(mode_e'(SHAPE_MODE)),
      .IN_W(SHAPE_IN_W),
      .IN_H(SHAPE_IN_H),
      .IN_C(SHAPE_IN_C),
      .OUT_C(SHAPE_OUT_C),
      .BAND(SHAPE_BAND),
      .BLOCKS(SHAPE_BLOCKS),
      .PAD(SHAPE_PAD),
      .RES(SHAPE_RES),
      .STREAM(SHAPE_STREAM),
      .KEEP(SHAPE_KEEP),
      .STRIDE2(SHAPE_STRIDE2),
      .SPARSE(SHAPE_SPARSE)
  ) u_shape (
      .o_desc(shape_desc)
  );

  // Legal behaviour of the neighbours and small layers
  always_comb begin
    if (init_r) assume (!i_rst_n);

    // Offers are held until taken, none while dropping
    assume (!offer_r || i_desc_valid || abort_r || drop_r);
    assume (!offer_r || !i_desc_valid || (i_desc == offer_desc_r));
    assume (!i_desc_valid || (!abort_r && !drop_r && !clear_r));

    // Small INT8 layers in three modes, regions placed apart. Only the fixed layer of a
    // prefix may be stride-2 F(2x2), so the free descriptors of every proof stay as they were.
    assume (i_desc.mode inside {MODE_DIRECT, MODE_WINO2, MODE_CONV1});
    assume (!i_desc.fp16 && !i_desc.src_spad && !i_desc.dst_spad);
    assume (!i_desc.stride2 || ((PREFIX != 0) && SHAPE_STRIDE2 && (i_desc.mode == MODE_WINO2)));
    assume (!i_desc.pad || (i_desc.mode != MODE_CONV1));
    assume (i_desc.in_w >= 1 && i_desc.in_w <= 6 && i_desc.in_h >= 1 && i_desc.in_h <= 3);
    assume (i_desc.in_c >= 1 && i_desc.in_c <= 16 && i_desc.out_c >= 1 && i_desc.out_c <= 16);
    assume (i_desc.band_rows >= 1 && i_desc.band_rows <= 2);
    assume (i_desc.blocks >= 1 && i_desc.blocks <= 2);
    assume (i_desc.event_wait == '0 && i_desc.event_set == '0);
    assume (post_rest == '0);
    assume (i_desc.in_addr == 40'h00_0001_0000 && i_desc.out_addr == 40'h00_0002_0000);
    assume (i_desc.res_addr == 40'h00_0003_0000 && i_desc.wgt_addr == 40'h00_0004_0000);
    assume (i_desc.par_addr == 40'h00_0005_0000);
    assume (i_desc.in_row_pitch == 32'h100 && i_desc.in_plane_pitch == 32'h1000);
    assume (i_desc.out_row_pitch == 32'h100 && i_desc.out_plane_pitch == 32'h1000);
    assume (i_desc.res_row_pitch == 32'h100 && i_desc.res_plane_pitch == 32'h1000);
    assume (i_desc.in_base[0] == 16'h0000 && i_desc.in_base[1] == 16'h0400);
    assume (i_desc.res_base[0] == 16'h0800 && i_desc.res_base[1] == 16'h0C00);
    assume (i_desc.out_base[0] == 16'h1000 && i_desc.out_base[1] == 16'h1400);
    assume (i_desc.in_rp == 16'd16 && i_desc.in_pp == 16'd128);
    assume (i_desc.res_rp == 16'd16 && i_desc.res_pp == 16'd64);
    assume (i_desc.out_rp == 16'd16 && i_desc.out_pp == 16'd64);

    // One layer of the given shape, every neighbour ready at once
    if (PREFIX != 0) begin
      assume (!i_desc_valid || (i_desc == shape_desc));
      assume (!i_abort_go && i_load_ready && i_load_pop && i_store_ready && i_read_pop);
      assume (i_write_pop && i_kreq_take && i_kset_load && i_kset_free && i_step_take);
      assume (i_retire_pop && i_drain_pop && i_job_take && i_post_pop);
    end

    // Bounded neighbours
    if (PROGRESS != 0) begin
      assume (i_rst_n || init_r);
      assume (!i_abort_go);
      assume (load_wait_r < WAIT_W'(ENV_WAIT));
      assume (store_wait_r < WAIT_W'(ENV_WAIT));
      assume (fifo_wait_r < WAIT_W'(ENV_WAIT));
      assume (kernel_wait_r < WAIT_W'(ENV_WAIT));
      assume (array_wait_r < WAIT_W'(ENV_WAIT));
    end
  end

  // A started layer keeps moving: some handshake of the sequencer fires within the bound
  assign activity = (load_valid && load_ready) || (store_valid && store_ready) ||
      (step_valid && step_ready) || (kreq_valid && kreq_ready) || (job_valid && job_ready) ||
      u_dut.cq_pop || desc_done_valid || inval_valid;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && (PROGRESS != 0)) assert (stall_r < WAIT_W'(STALL_BOUND));
  end

`ifdef FORMAL_COVER
  // Reach every slot move and the end of the layer, so that no property holds vacuously
  always_ff @(posedge i_clk) begin
    if (i_rst_n && (COVER_SET == 1)) begin
      cover (load_done_valid);
      cover (u_dut.cq_pop);
      cover (step_valid && step_ready);
      cover (kreq_valid && kreq_ready);
    end
    if (i_rst_n && (COVER_SET == 2)) begin
      cover (retire_valid && retire_task_last);
      cover (job_done_valid);
      cover (store_valid && store_ready);
      cover (store_read_done_valid);
      cover (desc_done_valid);
      cover (idle && (u_dut.layer_count_r == 0));
    end
  end
`endif

  // Mark sparse steps of a full pair and of the last odd pair. The prefix run
  // looks for them in its trace, so they are kept through synthesis.
  (* keep *)logic pair_step;
  (* keep *)logic odd_pair_step;

  assign pair_step = step_valid && step_ready && !step.idle && step.sparse &&
      (step.pair_mask != '0);
  assign odd_pair_step = step_valid && step_ready && !step.idle && step.sparse &&
      (step.pair_mask == '0);

  // Outputs checked by the unit testbench
  logic unused_outputs;
  assign unused_outputs = ^{desc_done_idx, inval_code, write_head.slot, load, store, kreq,
                            step, job, stall_load, stall_store};

endmodule
