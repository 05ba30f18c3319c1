// Kernel transform

module pnp_ktx
  import pnp_pkg::*;
  import pnp_ktx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_kreq_valid,
    input kreq_t i_kreq,
    output logic o_kreq_ready,
    output logic o_kset_full,
    output logic o_wbr_valid,
    output wbuf_addr_t o_wbr_addr,
    input wbuf_word_t [1:0] i_wbr_rdata,
    input logic i_wbr_rvalid,
    output logic o_wset_valid,
    output logic [3:0] o_wset_group,
    output logic o_wset_all,
    output wset_t o_wset_data,
    output wsel_t o_wset_sel,
    input logic i_swapped,
    output logic o_wsum_valid,
    output logic o_wsum_buf,
    output wsums_t o_wsum,
    input logic i_wsum_ready,
    input logic i_clear,
    output logic o_idle
);

  localparam int unsigned SLOTS_N = 2;
  localparam int unsigned WSUM_DEPTH = 4;
  localparam int unsigned WORD_AW = WBUF_AW - 1;
  localparam int unsigned PENDING_W = $clog2(WSUM_DEPTH + 1);

  typedef logic [CHUNK_W-1:0] chunk_t;
  typedef logic [WORD_AW-1:0] word_addr_t;
  typedef logic [PENDING_W-1:0] pending_t;

  logic accept;
  logic alloc_r;
  logic rd_busy_r;
  logic rd_slot_r;
  logic rd_half_r;
  word_addr_t rd_word_r;
  chunk_t rd_chunk_r;
  chunk_t rd_chunks_r;
  logic rd_last;

  logic [WBUF_RD_LAT-1:0] tag_valid_r;
  logic [WBUF_RD_LAT-1:0] tag_live_r;
  logic [WBUF_RD_LAT-1:0] tag_slot_r;
  logic [WBUF_RD_LAT-1:0] tag_last_r;
  chunk_t [WBUF_RD_LAT-1:0] tag_chunk_r;
  logic ret_valid;
  logic ret_slot;
  logic ret_last;
  chunk_t ret_chunk;

  logic [SLOTS_N-1:0] slot_busy_r;
  logic [SLOTS_N-1:0] slot_ready_r;
  pass_t [SLOTS_N-1:0] slot_pass_r;
  raw_t [SLOTS_N-1:0] slot_raw_r;
  tail_t [SLOTS_N-1:0] slot_tail_r;
  logic write_ptr_r;

  logic pass_start;
  logic pass_done;
  pending_t pending_r;
  logic sum_room;
  logic wsum_pop;
  logic sum_valid;
  logic sum_clear;
  logic sum_last;
  logic sum_buf;
  logic set_busy;
  logic sum_busy;
  logic sum_zero;
  logic pass_fp16;
  logic int8_valid;
  logic int8_start;
  logic int8_done;
  logic int8_empty;
  logic fp_valid;
  logic fp_start;
  logic fp_done;
  logic fp_empty;
  logic fp_out_valid;
  logic [3:0] fp_group;
  logic fp_all;
  logic fp_last;
  wset_t fp_data;
  logic fp_sum_clear;
  logic fp_sum_last;
  logic fp_buffer;
  logic fp_ready;

  // Take requests into free slots
  assign rd_last = (rd_chunk_r == rd_chunks_r - chunk_t'(1));
  assign o_kreq_ready = !slot_busy_r[alloc_r] && (!rd_busy_r || rd_last);
  assign accept = i_kreq_valid && o_kreq_ready;

  // Read the pair block
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      rd_busy_r <= 1'b0;
      alloc_r   <= 1'b0;
    end else begin
      if (accept) begin
        rd_busy_r <= 1'b1;
        alloc_r   <= !alloc_r;
      end else if (rd_last) begin
        rd_busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      rd_slot_r   <= alloc_r;
      rd_half_r   <= i_kreq.half;
      rd_word_r   <= i_kreq.word;
      rd_chunk_r  <= '0;
      rd_chunks_r <= block_chunks(i_kreq.mode, i_kreq.fp16, i_kreq.sparse);
    end else if (rd_busy_r) begin
      rd_word_r  <= rd_word_r + word_addr_t'(2);
      rd_chunk_r <= rd_chunk_r + chunk_t'(1);
    end
  end

  assign o_wbr_valid = rd_busy_r;
  assign o_wbr_addr  = {rd_half_r, rd_word_r};

  // Follow each read to its return. The weight buffer still returns reads issued
  // before a clear, so a clear drops them here instead of forgetting them.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r <= '0;
    end else begin
      tag_valid_r <= {tag_valid_r[WBUF_RD_LAT-2:0], rd_busy_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      tag_live_r <= '0;
    end else begin
      tag_live_r <= {tag_live_r[WBUF_RD_LAT-2:0], rd_busy_r};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_slot_r  <= {tag_slot_r[WBUF_RD_LAT-2:0], rd_slot_r};
    tag_last_r  <= {tag_last_r[WBUF_RD_LAT-2:0], rd_last};
    tag_chunk_r <= {tag_chunk_r[WBUF_RD_LAT-2:0], rd_chunk_r};
  end

  assign ret_valid = tag_live_r[WBUF_RD_LAT-1];
  assign ret_slot  = tag_slot_r[WBUF_RD_LAT-1];
  assign ret_last  = tag_last_r[WBUF_RD_LAT-1];
  assign ret_chunk = tag_chunk_r[WBUF_RD_LAT-1];

  // Stage returned words
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS_N; s++) begin
      for (int c = 0; c < RAW_CHUNKS; c++) begin
        if (ret_valid && (ret_slot == s[0]) && (ret_chunk == chunk_t'(c))) begin
          slot_raw_r[s][c*CHUNK_BYTES+:CHUNK_BYTES] <= {i_wbr_rdata[1], i_wbr_rdata[0]};
        end
      end
      for (int c = 0; c < TAIL_CHUNKS; c++) begin
        if (ret_valid && (ret_slot == s[0]) && (ret_chunk == chunk_t'(RAW_CHUNKS + c))) begin
          slot_tail_r[s][c*CHUNK_BYTES+:CHUNK_BYTES] <= {i_wbr_rdata[1], i_wbr_rdata[0]};
        end
      end
      if (accept && (alloc_r == s[0])) begin
        slot_pass_r[s].mode <= i_kreq.mode;
        slot_pass_r[s].fp16 <= i_kreq.fp16;
        slot_pass_r[s].stride2 <= i_kreq.stride2 && (i_kreq.mode == MODE_WINO2);
        slot_pass_r[s].tap <= i_kreq.tap;
        slot_pass_r[s].round <= i_kreq.round;
        slot_pass_r[s].sparse <= i_kreq.sparse;
        slot_pass_r[s].in_mask <= i_kreq.in_mask;
        slot_pass_r[s].pair_mask <= i_kreq.pair_mask;
        slot_pass_r[s].sum_clear <= i_kreq.sum_clear;
        slot_pass_r[s].sum_last <= i_kreq.sum_last;
        slot_pass_r[s].buffer <= i_kreq.buffer;
      end
    end
  end

  // Track slot lifetimes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      slot_busy_r  <= '0;
      slot_ready_r <= '0;
      write_ptr_r  <= 1'b0;
    end else begin
      for (int s = 0; s < SLOTS_N; s++) begin
        if (accept && (alloc_r == s[0])) begin
          slot_busy_r[s] <= 1'b1;
        end else if (pass_done && (write_ptr_r == s[0])) begin
          slot_busy_r[s] <= 1'b0;
        end
        if (ret_valid && ret_last && (ret_slot == s[0])) begin
          slot_ready_r[s] <= 1'b1;
        end else if (pass_done && (write_ptr_r == s[0])) begin
          slot_ready_r[s] <= 1'b0;
        end
      end
      if (pass_done) begin
        write_ptr_r <= !write_ptr_r;
      end
    end
  end

  // Reserve weight sum room
  assign wsum_pop = o_wsum_valid && i_wsum_ready;
  assign sum_room = (pending_r < pending_t'(WSUM_DEPTH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      pending_r <= '0;
    end else begin
      pending_r <= pending_r + pending_t'(pass_start && slot_pass_r[write_ptr_r].sum_last)
          - pending_t'(wsum_pop);
    end
  end

  // Start a pass of the other format only after the last one has left its builder
  assign pass_fp16  = slot_pass_r[write_ptr_r].fp16;
  assign int8_valid = slot_ready_r[write_ptr_r] && !pass_fp16 && fp_empty;
  assign fp_valid   = slot_ready_r[write_ptr_r] && pass_fp16 && int8_empty;
  assign pass_start = int8_start || fp_start;
  assign pass_done  = int8_done || fp_done;

  pnp_ktx_set u_set (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_pass_valid  (int8_valid),
      .i_pass        (slot_pass_r[write_ptr_r]),
      .i_raw         (slot_raw_r[write_ptr_r]),
      .i_tail        (slot_tail_r[write_ptr_r]),
      .i_sum_room    (sum_room),
      .i_fp_valid    (fp_out_valid),
      .i_fp_group    (fp_group),
      .i_fp_all      (fp_all),
      .i_fp_last     (fp_last),
      .i_fp_data     (fp_data),
      .i_fp_sum_clear(fp_sum_clear),
      .i_fp_sum_last (fp_sum_last),
      .i_fp_buffer   (fp_buffer),
      .o_fp_ready    (fp_ready),
      .o_pass_start  (int8_start),
      .o_pass_done   (int8_done),
      .o_wset_valid  (o_wset_valid),
      .o_wset_group  (o_wset_group),
      .o_wset_all    (o_wset_all),
      .o_wset_data   (o_wset_data),
      .o_wset_sel    (o_wset_sel),
      .i_swapped     (i_swapped),
      .o_kset_full   (o_kset_full),
      .o_sum_valid   (sum_valid),
      .o_sum_clear   (sum_clear),
      .o_sum_last    (sum_last),
      .o_sum_buf     (sum_buf),
      .o_sum_zero    (sum_zero),
      .i_clear       (i_clear),
      .o_busy        (set_busy),
      .o_empty       (int8_empty)
  );

  pnp_ktx_fp u_fp (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_pass_valid(fp_valid),
      .i_pass      (slot_pass_r[write_ptr_r]),
      .i_raw       (slot_raw_r[write_ptr_r]),
      .i_sum_room  (sum_room),
      .o_pass_start(fp_start),
      .o_pass_done (fp_done),
      .o_valid     (fp_out_valid),
      .o_group     (fp_group),
      .o_all       (fp_all),
      .o_last      (fp_last),
      .o_data      (fp_data),
      .o_sum_clear (fp_sum_clear),
      .o_sum_last  (fp_sum_last),
      .o_buffer    (fp_buffer),
      .i_ready     (fp_ready),
      .i_clear     (i_clear),
      .o_empty     (fp_empty)
  );

  pnp_ktx_sum #(
      .DEPTH(WSUM_DEPTH)
  ) u_sum (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (sum_valid),
      .i_set       (o_wset_data),
      .i_zero      (sum_zero),
      .i_sum_clear (sum_clear),
      .i_sum_last  (sum_last),
      .i_buffer    (sum_buf),
      .o_wsum_valid(o_wsum_valid),
      .o_wsum_buf  (o_wsum_buf),
      .o_wsum      (o_wsum),
      .i_wsum_ready(i_wsum_ready),
      .i_clear     (i_clear),
      .o_busy      (sum_busy)
  );

  // Report idle
  assign o_idle = !rd_busy_r && !(|tag_live_r) && !(|(slot_busy_r & ~slot_ready_r)) && !set_busy
      && !sum_busy && (fp_empty || (fp_out_valid && !fp_ready));

  // Assertions
  a_kreq_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_kreq_valid && !o_kreq_ready |=> i_kreq_valid && $stable(
      i_kreq
  ));

  a_wino4_fp16 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_kreq_valid && (i_kreq.mode == MODE_WINO4) |-> i_kreq.fp16 && (i_kreq.round <= 2'd2));

  a_known_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_kreq_valid |-> i_kreq.mode inside {MODE_DIRECT, MODE_WINO2, MODE_WINO4, MODE_DW,
      MODE_CONV1, MODE_MATMUL});

  a_tap_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_kreq_valid && (i_kreq.mode inside {MODE_DIRECT, MODE_DW}) |-> i_kreq.tap < 4'(TAPS));

  a_no_accept_while_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !slot_busy_r[alloc_r]);

  a_read_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_valid_r[WBUF_RD_LAT-1] == i_wbr_rvalid);

  a_pending_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r <= pending_t'(WSUM_DEPTH));

  a_wsum_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      o_wsum_valid && !i_wsum_ready |=> o_wsum_valid && $stable(
      o_wsum
  ) && $stable(
      o_wsum_buf
  ));

  // Check sparse requests
  a_sparse_int8_wino2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_kreq_valid && i_kreq.sparse |-> (i_kreq.mode == MODE_WINO2) && !i_kreq.fp16
      && !i_kreq.stride2 && (i_kreq.tap == '0) && (i_kreq.round == '0));

  // Check stride-2 taps and phases
  a_phase_tap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_kreq_valid && i_kreq.stride2 && (i_kreq.mode == MODE_WINO2) |-> (i_kreq.tap == '0)
      && (!i_kreq.sum_clear || (i_kreq.round == 2'd0))
      && (!i_kreq.sum_last || (i_kreq.round == 2'd3)));

  // Check F(2x2) rounds
  a_wino2_round :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_kreq_valid && (i_kreq.mode == MODE_WINO2) && !i_kreq.stride2 |-> (i_kreq.round == '0));

`ifndef SYNTHESIS
  logic phase_open_r;
  logic [1:0] phase_next_r;
  logic phase_half_r;
  logic [WORD_AW-1:0] phase_word_r;
  logic [LANES-1:0] phase_mask_r;
  logic phase_fp16_r;
  logic phase_buffer_r;
  logic phase_kreq;

  // Track phases per pair
  assign phase_kreq = i_kreq.stride2 && (i_kreq.mode == MODE_WINO2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      phase_open_r <= 1'b0;
      phase_next_r <= '0;
    end else if (accept) begin
      phase_open_r <= phase_kreq && (i_kreq.round != 2'd3);
      phase_next_r <= i_kreq.round + 2'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      phase_half_r   <= i_kreq.half;
      phase_word_r   <= i_kreq.word;
      phase_mask_r   <= i_kreq.in_mask;
      phase_fp16_r   <= i_kreq.fp16;
      phase_buffer_r <= i_kreq.buffer;
    end
  end

  // Check the phase order
  a_phase_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      accept && (phase_kreq || phase_open_r) |-> (phase_kreq && (phase_open_r ?
      ((i_kreq.round == phase_next_r) && (i_kreq.half == phase_half_r)
      && (i_kreq.word == phase_word_r) && (i_kreq.in_mask == phase_mask_r)
      && (i_kreq.fp16 == phase_fp16_r) && (i_kreq.buffer == phase_buffer_r))
      : (i_kreq.round == 2'd0))));
`endif

endmodule
