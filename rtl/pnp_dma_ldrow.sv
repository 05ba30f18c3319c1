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

  localparam int unsigned ALIGN_DEPTH = 256;
  localparam int unsigned TASK_DEPTH = 8;
  localparam int unsigned BURST_DEPTH = 4;

  // Per-row constants
  typedef struct packed {
    dma_task_t work;
    addr_t ext_row;
    logic in_image;
    logic plane_last;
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
  ld_burst_row_t s2_burst_r;
  logic s3_valid_r;
  ld_align_row_t s3_align_r;
  ld_align_task_t s3_task_r;
  ld_burst_row_t s3_burst_r;
  beat_addr_t s3_last_beat_r;
  logic s3_multi_r;
  logic first_r;
  logic task_full;
  logic task_empty;

  // Open burst state
  logic chain_open_r;
  logic burst_open_r;
  beat_addr_t chain_last_r;
  logic [$clog2(MERGE_ROWS+1)-1:0] chain_rows_r;

  logic s3_go;
  logic s2_go;
  logic s1_go;
  logic s3_free;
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

  logic s2_axi;
  logic s3_axi;
  logic after_open;
  beat_addr_t after_last;
  logic [$clog2(MERGE_ROWS+1)-1:0] after_rows;
  logic base_open;
  beat_addr_t base_last;
  logic [BLOCK_BEATS_W-1:0] distance;
  logic joins;
  logic shared;
  elems_t read_beats;
  logic [BLOCK_BEATS_W-1:0] read_low;
  logic s3_reads;
  logic s3_close;
  logic s3_marker;
  logic s3_burst_push;
  ld_burst_row_t s3_burst_out;

  elems_t cols;

  // Stage 1, image columns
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
    s1_nxt.in_image = i_row.in_image;
    s1_nxt.plane_last = i_row.plane_last;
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

  // Stage 2, beat range
  assign dropped = i_abort || (i_drop_valid && age_ge(
      s1_r.work.desc_idx, i_drop_idx, i_cons_idx, i_ring_mask
  ));
  assign shift = s1_r.ext_row[OFFSET_W-1:0] + s1_r.x0_low;
  assign pre_bytes = BYTE_W'({s1_r.pre_units, 3'b000});
  assign end_bytes = BYTE_W'({s1_r.end_units, 3'b000});
  assign real_first = ELEMS_W'((pre_bytes + BYTE_W'(shift)) >> OFFSET_W);
  assign real_last = ELEMS_W'((end_bytes + BYTE_W'(shift) - 1'b1) >> OFFSET_W);
  assign has_data = s1_r.in_image && s1_r.has_cols && !dropped;

  assign s3_free = !s3_valid_r || s3_go;
  assign s2_free = !s2_valid_r || s2_go;
  assign s1_free = !s1_valid_r || s1_go;
  assign s2_go = s2_valid_r && s3_free;
  assign s1_go = s1_valid_r && s2_free;
  assign o_row_ready = s1_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
    end else begin
      if (s1_free) begin
        s1_valid_r <= i_row_valid;
      end
      if (s2_free) begin
        s2_valid_r <= s1_go;
      end
      if (s3_free) begin
        s3_valid_r <= s2_go;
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
      s2_align_r.plane_last <= s1_r.plane_last;
      s2_align_r.last <= s1_r.last;
      s2_align_r.has_data <= has_data;
      s2_align_r.reuse <= 1'b0;
      s2_align_r.gap <= '0;
      s2_align_r.shift <= shift;
      s2_task_r.kind <= s1_r.work.kind;
      s2_task_r.spad_src <= s1_r.work.spad_ext;
      s2_task_r.slot <= s1_r.work.slot;
      s2_task_r.desc_idx <= s1_r.work.desc_idx;
      s2_task_r.pre_units <= s1_r.pre_units;
      s2_task_r.end_units <= s1_r.end_units;
      s2_task_r.first_byte <= pre_bytes;
      s2_task_r.last_byte <= end_bytes - 1'b1;
      s2_task_r.elems <= s1_r.elems;
      s2_task_r.row_words <= s1_r.row_words;
      s2_task_r.sp <= s1_r.work.sp;
      s2_task_r.lin_dst <= s1_r.work.lin_dst;
      s2_task_r.pad_byte <= s1_r.work.fp16 ? 8'h00 : s1_r.work.pad_value[7:0];
      s2_burst_r.beat <= BEAT_AW'((s1_r.ext_row + AXI_AW'(s1_r.col_bytes)) >> OFFSET_W);
      s2_burst_r.beats <= real_last - real_first + 1'b1;
      s2_burst_r.desc_idx <= s1_r.work.desc_idx;
      s2_burst_r.spad_src <= s1_r.work.spad_ext;
      s2_burst_r.joins <= 1'b0;
      s2_burst_r.close <= 1'b0;
      s2_burst_r.marker <= 1'b0;
    end
  end

  // Stage 3, burst sharing
  // A row leaves only once the next row is known, so that it can tell whether that row
  // joins its burst.
  assign s2_axi   = s2_align_r.has_data && !s2_burst_r.spad_src;
  assign s3_axi   = s3_align_r.has_data && !s3_burst_r.spad_src;

  // Sharing after the stage 3 row
  // The chain stays open while a later row may still join, and the generator's burst
  // while it can grow.
  assign s3_reads = s3_axi && (s3_burst_r.beats != '0);

  always_comb begin
    after_open = 1'b0;
    after_last = chain_last_r;
    after_rows = chain_rows_r + 1'b1;
    if (s3_axi) begin
      after_last = s3_last_beat_r;
      if (s3_reads && !(s3_burst_r.joins && !s3_multi_r)) begin
        after_rows = 1;
      end
      after_open = !s3_align_r.last && (after_rows < ($bits(after_rows))'(MERGE_ROWS));
    end else if (chain_open_r) begin
      after_open = !s3_align_r.last && (after_rows < ($bits(after_rows))'(MERGE_ROWS));
    end
  end

  // Join the stage 2 row
  assign base_open = s3_valid_r ? after_open : chain_open_r;
  assign base_last = s3_valid_r ? after_last : chain_last_r;
  assign distance = s2_burst_r.beat[BLOCK_BEATS_W-1:0] - base_last[BLOCK_BEATS_W-1:0];
  assign joins = s2_axi && base_open &&
      (s2_burst_r.beat[BEAT_AW-1:BLOCK_BEATS_W] == base_last[BEAT_AW-1:BLOCK_BEATS_W]) &&
      (s2_burst_r.beat[BLOCK_BEATS_W-1:0] >= base_last[BLOCK_BEATS_W-1:0]) &&
      (distance <= BLOCK_BEATS_W'(GAP_BEATS + 1));
  assign shared = joins && (distance == '0);

  // A row that starts in the shared beat reads from the beat after it, which
  // starts a new burst when the shared beat ends its block
  assign read_beats = s2_burst_r.beats - ELEMS_W'(shared);
  assign read_low = s2_burst_r.beat[BLOCK_BEATS_W-1:0] + BLOCK_BEATS_W'(shared);

  // Close the chain
  assign s3_close = !after_open || (s2_valid_r && s2_axi && !joins);
  assign s3_marker = !s3_reads && burst_open_r && s3_close;
  assign s3_burst_push = s3_reads || (s3_align_r.has_data && s3_burst_r.spad_src) || s3_marker;

  always_comb begin
    s3_burst_out = s3_burst_r;
    s3_burst_out.close = s3_close;
    s3_burst_out.marker = s3_marker;
    if (s3_marker) begin
      s3_burst_out.beats = '0;
      s3_burst_out.joins = 1'b0;
    end
  end

  assign s3_go = s3_valid_r && !align_full && (!first_r || !task_full) &&
      (!s3_burst_push || !burst_full) && (s3_align_r.last || s2_valid_r);

  always_ff @(posedge i_clk) begin
    if (s2_go) begin
      s3_align_r <= s2_align_r;
      s3_align_r.reuse <= shared;
      s3_align_r.gap <= (joins && !shared) ? 2'(distance - 1'b1) : '0;
      s3_task_r <= s2_task_r;
      s3_burst_r <= s2_burst_r;
      s3_burst_r.beat <= s2_burst_r.beat + BEAT_AW'(shared);
      s3_burst_r.beats <= read_beats;
      s3_burst_r.joins <= joins && !(shared && (base_last[BLOCK_BEATS_W-1:0] == '1));
      s3_last_beat_r <= s2_burst_r.beat + BEAT_AW'(s2_burst_r.beats) - 1'b1;
      s3_multi_r <= ((ELEMS_W + 1)'(read_low) + (ELEMS_W + 1)'(read_beats)) >
          (ELEMS_W + 1)'(1 << BLOCK_BEATS_W);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_open_r <= 1'b0;
      chain_rows_r <= '0;
      burst_open_r <= 1'b0;
    end else if (s3_go) begin
      chain_open_r <= after_open && !s3_close;
      chain_rows_r <= after_rows;
      if (s3_reads) begin
        burst_open_r <= !s3_close && (s3_last_beat_r[BLOCK_BEATS_W-1:0] != '1);
      end else if (s3_marker) begin
        burst_open_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_go) begin
      chain_last_r <= after_last;
    end
  end

  // Queue task constants
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r <= 1'b1;
    end else if (s3_go) begin
      first_r <= s3_align_r.last;
    end
  end

  pnp_fifo #(
      .WIDTH($bits(ld_align_task_t)),
      .DEPTH(TASK_DEPTH)
  ) u_task_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (s3_go && first_r),
      .i_data (s3_task_r),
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
      .i_push (s3_go),
      .i_data (s3_align_r),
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
      .i_push (s3_go && s3_burst_push),
      .i_data (s3_burst_out),
      .i_pop  (i_burst_pop),
      .o_data (o_burst),
      .o_empty(burst_empty),
      .o_full (burst_full),
      .o_count()
  );

  assign o_align_valid = !align_empty;
  assign o_burst_valid = !burst_empty;
  assign o_idle = !s1_valid_r && !s2_valid_r && !s3_valid_r && align_empty && burst_empty &&
      task_empty;

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_align_valid |-> !task_empty)
  else $error("pnp_dma_ldrow: row queued without its task");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_valid_r && s3_burst_r.joins |->
                   s3_axi && (s3_align_r.gap <= 2'(GAP_BEATS)) && !(s3_align_r.reuse && s3_align_r.gap != '0))
  else $error("pnp_dma_ldrow: joining row with a bad gap");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_go && s3_reads && s3_burst_r.joins |->
                   burst_open_r)
  else $error("pnp_dma_ldrow: row joins a burst that is closed");

endmodule

// verilator lint_on PINCONNECTEMPTY
