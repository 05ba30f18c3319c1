// DMA store row split

// verilator lint_off PINCONNECTEMPTY
// Queue status outputs that a queue's user does not need are left open

module pnp_dma_strow
  import pnp_pkg::*;
  import pnp_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_row_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Stores never start outside the image
    input row_t i_row,
    // verilator lint_on UNUSEDSIGNAL
    output logic o_row_ready,
    input logic i_abort,
    input logic i_drop_valid,
    input idx_t i_drop_idx,
    input idx_t i_cons_idx,
    input idx_t i_ring_mask,
    output logic o_spr_valid,
    output logic [1:0] o_spr_en,
    output spad_addr_t [1:0] o_spr_addr,
    input logic i_spr_ready,
    output logic o_align_valid,
    output st_align_row_t o_align,
    input logic i_align_pop,
    output logic o_idle
);

  localparam int unsigned ALIGN_DEPTH = 8;
  localparam int unsigned READ_DEPTH = 4;

  typedef struct packed {
    dma_task_t work;
    tag_t tag;
    addr_t ext_row;
    spad_addr_t sp_row;
    logic last;
    logic [BYTE_W-1:0] col_bytes;
    bytes_t length;
    elems_t row_words;
    elems_t chunks;
  } split_t;

  logic s1_valid_r;
  split_t s1_r;
  logic s2_valid_r;
  st_align_row_t s2_align_r;
  st_read_row_t s2_read_r;
  logic s2_reads_r;

  logic rd_active_r;
  spad_addr_t rd_addr_r;
  elems_t rd_left_r;
  elems_t rd_word_r;
  elems_t rd_words_r;
  logic spr_valid_r;
  logic [1:0] spr_en_r;
  spad_addr_t [1:0] spr_addr_r;

  split_t s1_nxt;
  logic s1_free;
  logic s1_go;
  logic s2_free;
  logic s2_go;
  logic dropped;
  addr_t dst;
  elems_t elems;
  elems_t reads;
  logic align_full;
  logic align_empty;
  logic read_full;
  logic read_empty;
  st_read_row_t read_head;
  logic read_take;
  logic rd_issue;

  elems_t cols;

  // Stage 1, row sizes
  assign cols = ELEMS_W'(i_row.work.cols);

  always_comb begin
    s1_nxt.work = i_row.work;
    s1_nxt.tag = i_row.tag;
    s1_nxt.ext_row = i_row.ext_row;
    s1_nxt.sp_row = i_row.sp_row;
    s1_nxt.last = i_row.last;
    if (i_row.work.fp16) begin
      s1_nxt.col_bytes = BYTE_W'({i_row.work.x0[DIM_W-1:0], 4'b0000});
      s1_nxt.length = BYTE_W'({i_row.work.cols, 4'b0000});
      s1_nxt.row_words = cols;
      s1_nxt.chunks = (cols + ELEMS_W'(1)) >> 1;
    end else begin
      s1_nxt.col_bytes = BYTE_W'({i_row.work.x0[DIM_W-1:0], 3'b000});
      s1_nxt.length = BYTE_W'({i_row.work.cols, 3'b000});
      s1_nxt.row_words = (cols + ELEMS_W'(1)) >> 1;
      s1_nxt.chunks = (cols + ELEMS_W'(3)) >> 2;
    end
  end

  // Stage 2, destination beats
  assign dropped = i_abort || (i_drop_valid && age_ge(
      s1_r.work.desc_idx, i_drop_idx, i_cons_idx, i_ring_mask
  ));
  assign dst = s1_r.ext_row + AXI_AW'(s1_r.col_bytes);
  assign elems = ELEMS_W'((BYTE_W'(dst[OFFSET_W-1:0]) + s1_r.length - 1'b1) >> OFFSET_W) + 1'b1;
  assign reads = (elems < s1_r.chunks) ? elems : s1_r.chunks;

  assign s1_free = !s1_valid_r || s1_go;
  assign s1_go = s1_valid_r && s2_free;
  assign s2_free = !s2_valid_r || s2_go;
  assign s2_go = s2_valid_r && !align_full && (!s2_reads_r || !read_full);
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
      s2_align_r.spad_dst <= s1_r.work.spad_ext;
      s2_align_r.last <= s1_r.last;
      s2_align_r.slot <= s1_r.work.slot;
      s2_align_r.desc_idx <= s1_r.work.desc_idx;
      s2_align_r.tag <= s1_r.tag;
      s2_align_r.shift <= (OFFSET_W + 1)'(AXI_SW) - (OFFSET_W + 1)'(dst[OFFSET_W-1:0]);
      s2_align_r.dst <= dst;
      s2_align_r.length <= s1_r.length;
      s2_align_r.elems <= elems;
      s2_align_r.chunks <= s1_r.chunks;
      s2_read_r.sp_row <= s1_r.sp_row;
      s2_read_r.chunks <= reads;
      s2_read_r.row_words <= s1_r.row_words;
      s2_reads_r <= !dropped;
    end
  end

  // Row queues
  pnp_fifo #(
      .WIDTH($bits(st_align_row_t)),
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
      .WIDTH($bits(st_read_row_t)),
      .DEPTH(READ_DEPTH)
  ) u_read_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (s2_go && s2_reads_r),
      .i_data (s2_read_r),
      .i_pop  (read_take),
      .o_data (read_head),
      .o_empty(read_empty),
      .o_full (read_full),
      .o_count()
  );

  // Read source chunks
  assign rd_issue  = rd_active_r && (!spr_valid_r || i_spr_ready);
  assign read_take = !read_empty && (!rd_active_r || (rd_issue && (rd_left_r == ELEMS_W'(1))));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_active_r <= 1'b0;
    end else if (read_take) begin
      rd_active_r <= (read_head.chunks != '0);
    end else if (rd_issue && (rd_left_r == ELEMS_W'(1))) begin
      rd_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_take) begin
      rd_addr_r  <= read_head.sp_row;
      rd_left_r  <= read_head.chunks;
      rd_word_r  <= '0;
      rd_words_r <= read_head.row_words;
    end else if (rd_issue) begin
      rd_addr_r <= rd_addr_r + SPAD_AW'(2);
      rd_left_r <= rd_left_r - 1'b1;
      rd_word_r <= rd_word_r + ELEMS_W'(2);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spr_valid_r <= 1'b0;
    end else if (rd_issue) begin
      spr_valid_r <= 1'b1;
    end else if (i_spr_ready) begin
      spr_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_issue) begin
      spr_addr_r[0] <= rd_addr_r;
      spr_addr_r[1] <= rd_addr_r + 1'b1;
      spr_en_r[0]   <= 1'b1;
      spr_en_r[1]   <= (rd_word_r + 1'b1) < rd_words_r;
    end
  end

  assign o_spr_valid = spr_valid_r;
  assign o_spr_en = spr_en_r;
  assign o_spr_addr = spr_addr_r;
  assign o_align_valid = !align_empty;
  assign o_idle = !s1_valid_r && !s2_valid_r && align_empty && read_empty && !rd_active_r &&
      !spr_valid_r;

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_spr_valid && !i_spr_ready |=>
                   o_spr_valid && $stable(
      o_spr_addr
  ) && $stable(
      o_spr_en
  ))
  else $error("pnp_dma_strow: scratchpad read changed while waiting");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_row_valid && o_row_ready |-> !i_row.work.x0[DIM_W] && !i_row.work.y0[DIM_W])
  else $error("pnp_dma_strow: store with a negative origin");

endmodule

// verilator lint_on PINCONNECTEMPTY
