// DMA load row split

// verilator lint_off PINCONNECTEMPTY
// Queue status outputs that a queue's user does not need are left open

module pnp_dma_ldrow
  import pnp_pkg::*;
  import pnp_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_row_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Loads carry no store tag
    input row_t i_row,
    // verilator lint_on UNUSEDSIGNAL
    output logic o_row_ready,
    input logic i_abort,
    input logic i_drop_valid,
    input idx_t i_drop_idx,
    input idx_t i_cons_idx,
    input idx_t i_ring_mask,
    output logic o_burst_valid,
    output ld_burst_row_t o_burst,
    input logic i_burst_pop,
    output logic o_align_valid,
    output ld_align_row_t o_align,
    input logic i_align_pop,
    output ld_align_task_t o_task,
    input logic i_task_pop,
    output logic o_idle
);

  localparam int unsigned ALIGN_DEPTH = 32;
  localparam int unsigned TASK_DEPTH = 8;
  localparam int unsigned BURST_DEPTH = 4;

  // Per-row constants
  typedef struct packed {
    dma_task_t work;
    addr_t ext_row;
    spad_addr_t sp_row;
    logic in_image;
    logic last;
    logic linear;
    logic has_cols;
    logic [BYTE_W-1:0] col_bytes;
    logic [OFFSET_W-1:0] x0_low;
    units_t pre_units;
    units_t end_units;
    elems_t elems;
    elems_t row_words;
  } split_t;

  logic s1_valid_r;
  // verilator lint_off UNUSEDSIGNAL
  // Task fields that a load does not need
  split_t s1_r;
  // verilator lint_on UNUSEDSIGNAL
  logic s2_valid_r;
  ld_align_row_t s2_align_r;
  ld_align_task_t s2_task_r;
  logic first_r;
  logic task_full;
  logic task_empty;
  ld_burst_row_t s2_burst_r;

  logic s2_go;
  logic s1_go;
  logic s2_free;
  logic s1_free;
  logic burst_full;
  logic align_full;
  logic burst_empty;
  logic align_empty;

  logic linear;
  logic signed [DIM_W:0] x0;
  logic [DIM_W:0] col_lo;
  logic signed [DIM_W+1:0] col_limit;
  logic [DIM_W:0] col_hi;
  logic [DIM_W:0] col_start;
  split_t s1_nxt;

  logic dropped;
  logic [BYTE_W-1:0] pre_bytes;
  logic [BYTE_W-1:0] end_bytes;
  logic [OFFSET_W-1:0] shift;
  elems_t real_first;
  elems_t real_last;
  logic has_data;

  elems_t cols;

  // Stage 1: columns inside the image
  assign linear = (i_row.work.kind == TASK_LOAD_WGT) || (i_row.work.kind == TASK_LOAD_PAR);
  assign x0 = linear ? '0 : i_row.work.x0;
  assign col_lo = x0[DIM_W] ? (DIM_W + 1)'(-x0) : '0;
  assign col_limit = (DIM_W + 2)'(i_row.work.img_w) - (DIM_W + 2)'(x0);
  assign col_hi = col_limit[DIM_W+1] ? '0 :
      ((col_limit > (DIM_W + 2)'(i_row.work.cols)) ? (DIM_W + 1)'(i_row.work.cols) :
      (DIM_W + 1)'(col_limit));
  assign col_start = (DIM_W + 1)'(x0) + col_lo;

  assign cols = ELEMS_W'(i_row.work.cols);

  always_comb begin
    s1_nxt.work = i_row.work;
    s1_nxt.ext_row = i_row.ext_row;
    s1_nxt.sp_row = i_row.sp_row;
    s1_nxt.in_image = i_row.in_image;
    s1_nxt.last = i_row.last;
    s1_nxt.linear = linear;
    if (linear) begin
      s1_nxt.has_cols = (i_row.work.lin_words != '0);
      s1_nxt.col_bytes = '0;
      s1_nxt.x0_low = '0;
      s1_nxt.pre_units = '0;
      s1_nxt.end_units = UNIT_W'({i_row.work.lin_words, 2'b00});
      s1_nxt.elems = ELEMS_W'(i_row.work.lin_words);
      s1_nxt.row_words = ELEMS_W'({i_row.work.lin_words, 1'b0});
    end else if (i_row.work.fp16) begin
      s1_nxt.has_cols = (col_hi > col_lo);
      s1_nxt.col_bytes = BYTE_W'({col_start, 4'b0000});
      s1_nxt.x0_low = {x0[0], 4'b0000};
      s1_nxt.pre_units = UNIT_W'({col_lo, 1'b0});
      s1_nxt.end_units = UNIT_W'({col_hi, 1'b0});
      s1_nxt.elems = (cols + ELEMS_W'(1)) >> 1;
      s1_nxt.row_words = cols;
    end else begin
      s1_nxt.has_cols = (col_hi > col_lo);
      s1_nxt.col_bytes = BYTE_W'({col_start, 3'b000});
      s1_nxt.x0_low = {x0[1:0], 3'b000};
      s1_nxt.pre_units = UNIT_W'(col_lo);
      s1_nxt.end_units = UNIT_W'(col_hi);
      s1_nxt.elems = (cols + ELEMS_W'(3)) >> 2;
      s1_nxt.row_words = (cols + ELEMS_W'(1)) >> 1;
    end
  end

  // Stage 2: beat range of the row
  assign dropped = i_abort || (i_drop_valid && age_ge(
      s1_r.work.desc_idx, i_drop_idx, i_cons_idx, i_ring_mask
  ));
  assign shift = s1_r.ext_row[OFFSET_W-1:0] + s1_r.x0_low;
  assign pre_bytes = BYTE_W'({s1_r.pre_units, 3'b000});
  assign end_bytes = BYTE_W'({s1_r.end_units, 3'b000});
  assign real_first = ELEMS_W'((pre_bytes + BYTE_W'(shift)) >> OFFSET_W);
  assign real_last = ELEMS_W'((end_bytes + BYTE_W'(shift) - 1'b1) >> OFFSET_W);
  assign has_data = s1_r.in_image && s1_r.has_cols && !dropped;

  assign s2_free = !s2_valid_r || s2_go;
  assign s1_free = !s1_valid_r || s1_go;
  assign s1_go = s1_valid_r && s2_free;
  assign s2_go = s2_valid_r && !align_full && (!first_r || !task_full) &&
      (!s2_align_r.has_data || !burst_full);
  assign o_row_ready = s1_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      if (s1_free) begin
        s1_valid_r <= i_row_valid;
      end
      if (s2_free) begin
        s2_valid_r <= s1_go;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_row_valid && s1_free) begin
      s1_r <= s1_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_go) begin
      s2_align_r.skip <= dropped;
      s2_align_r.last <= s1_r.last;
      s2_align_r.has_data <= has_data;
      s2_align_r.shift <= shift;
      s2_align_r.real_first <= real_first;
      s2_align_r.real_last <= real_last;
      s2_align_r.sp_row <= s1_r.sp_row;
      s2_task_r.kind <= s1_r.work.kind;
      s2_task_r.spad_src <= s1_r.work.spad_ext;
      s2_task_r.slot <= s1_r.work.slot;
      s2_task_r.desc_idx <= s1_r.work.desc_idx;
      s2_task_r.pre_units <= s1_r.pre_units;
      s2_task_r.end_units <= s1_r.end_units;
      s2_task_r.elems <= s1_r.elems;
      s2_task_r.row_words <= s1_r.row_words;
      s2_task_r.lin_dst <= s1_r.work.lin_dst;
      s2_task_r.pad_byte <= s1_r.work.fp16 ? 8'h00 : s1_r.work.pad_value[7:0];
      s2_burst_r.addr <= s1_r.ext_row + AXI_AW'(s1_r.col_bytes);
      s2_burst_r.beats <= real_last - real_first + 1'b1;
      s2_burst_r.desc_idx <= s1_r.work.desc_idx;
      s2_burst_r.spad_src <= s1_r.work.spad_ext;
    end
  end

  // The first row of a task also queues the task's constants
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r <= 1'b1;
    end else if (s2_go) begin
      first_r <= s2_align_r.last;
    end
  end

  pnp_fifo #(
      .WIDTH($bits(ld_align_task_t)),
      .DEPTH(TASK_DEPTH)
  ) u_task_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (s2_go && first_r),
      .i_data (s2_task_r),
      .i_pop  (i_task_pop),
      .o_data (o_task),
      .o_empty(task_empty),
      .o_full (task_full),
      .o_count()
  );

  // Row queues
  pnp_fifo #(
      .WIDTH($bits(ld_align_row_t)),
      .DEPTH(ALIGN_DEPTH)
  ) u_align_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (s2_go),
      .i_data (s2_align_r),
      .i_pop  (i_align_pop),
      .o_data (o_align),
      .o_empty(align_empty),
      .o_full (align_full),
      .o_count()
  );

  pnp_fifo #(
      .WIDTH($bits(ld_burst_row_t)),
      .DEPTH(BURST_DEPTH)
  ) u_burst_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (s2_go && s2_align_r.has_data),
      .i_data (s2_burst_r),
      .i_pop  (i_burst_pop),
      .o_data (o_burst),
      .o_empty(burst_empty),
      .o_full (burst_full),
      .o_count()
  );

  assign o_align_valid = !align_empty;
  assign o_burst_valid = !burst_empty;
  assign o_idle = !s1_valid_r && !s2_valid_r && align_empty && burst_empty && task_empty;

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_align_valid |-> !task_empty)
  else $error("pnp_dma_ldrow: row queued without its task");

endmodule

// verilator lint_on PINCONNECTEMPTY
