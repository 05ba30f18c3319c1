// Post-processing beat queue and residual reads

module pnp_vpu_bq
  import pnp_pkg::*;
  import pnp_vpu_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_drain_valid,
    input drain_t i_drain,
    output logic o_drain_ready,
    output logic o_accept,
    input logic i_claimed,
    input logic i_claim_ctx,
    input logic i_in_ctx,
    input spad_addr_t [CTXS-1:0] i_res_base,
    input logic [CTXS-1:0][15:0] i_res_pitch,
    output logic [WORDS-1:0] o_spr_valid,
    output spad_addr_t [WORDS-1:0] o_spr_addr,
    input logic [WORDS-1:0] i_spr_gnt,
    input spad_word_t [WORDS-1:0] i_spr_rdata,
    input logic [WORDS-1:0] i_spr_rvalid,
    input logic [CTXS-1:0] i_ctx_ready,
    input logic i_room,
    input logic i_drained,
    output logic o_launch,
    output logic o_launch_ctx,
    output logic o_issue,
    output beat_t o_beat,
    output spad_word_t [WORDS-1:0] o_res,
    output logic o_empty
);

  localparam int unsigned DEPTH = 8;
  localparam int unsigned AW = $clog2(DEPTH);

  // Beat waiting for its residual words and its context
  typedef struct packed {
    beat_t beat;
    logic fp16;
    logic res_en;
    logic res_odd;
    spad_addr_t res_offset;
  } entry_t;

  entry_t [DEPTH-1:0] bq_r;
  logic [DEPTH-1:0] bq_load;
  spad_word_t bq_res_r[DEPTH][WORDS];
  logic [DEPTH-1:0][WORDS-1:0] bq_have_r;
  logic [AW:0] bq_wr_r;
  logic [AW:0] bq_rd_r;
  logic in_accept;
  logic bq_full;
  logic bq_empty;
  entry_t bq_in;

  // Residual requests, one lane per word
  logic [WORDS-1:0][AW:0] rq_ptr_r;
  logic [WORDS-1:0] rq_valid_r;
  spad_addr_t [WORDS-1:0] rq_addr_r;
  logic [WORDS-1:0][AW-1:0] rq_idx_r;
  logic [WORDS-1:0][1:0] rd_wait_r;
  logic [WORDS-1:0][1:0][AW-1:0] rd_idx_r;
  logic [WORDS-1:0] rq_more;
  logic [WORDS-1:0] rq_load;
  entry_t rq_entry[WORDS];
  spad_addr_t [WORDS-1:0] rq_next_addr;

  // Head of the queue
  logic [AW-1:0] head_idx;
  beat_t head;
  logic head_fp16;
  logic head_odd;
  logic launch;
  logic format_ok;
  logic last_fp16_r;
  logic issue_r;
  beat_t beat_r;
  spad_word_t [WORDS-1:0] res_r;

  // Accept beats once their job has a context
  assign bq_full = (bq_wr_r[AW] != bq_rd_r[AW]) && (bq_wr_r[AW-1:0] == bq_rd_r[AW-1:0]);
  assign bq_empty = bq_wr_r == bq_rd_r;
  assign o_drain_ready = ~bq_full & (~i_drain.first | i_claimed);
  assign in_accept = i_drain_valid & o_drain_ready;

  always_comb begin
    bq_in.beat.data = i_drain.data;
    bq_in.beat.x = i_drain.x;
    bq_in.beat.y = i_drain.y;
    bq_in.beat.quad = i_drain.quad;
    bq_in.beat.last = i_drain.last;
    bq_in.beat.ctx = i_drain.first ? i_claim_ctx : i_in_ctx;
    bq_in.fp16 = i_drain.job.fp16;
    bq_in.res_en = i_drain.job.post.res_en;
    bq_in.res_odd = ~i_drain.job.fp16 & i_drain.job.stride2 & (i_drain.job.mode == MODE_WINO2)
        & i_drain.x[0];
    bq_in.res_offset = spad_addr_t'(i_drain.y * i_drain.job.res_region.row_pitch)
        + (i_drain.job.fp16 ? spad_addr_t'(i_drain.x) : spad_addr_t'(i_drain.x[X_W-1:1]));
  end

  // Write the beat queue as separate registers
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      bq_load[e] = in_accept & (bq_wr_r[AW-1:0] == AW'(e));
    end
  end

  for (genvar e = 0; e < DEPTH; e++) begin : g_bq
    always_ff @(posedge i_clk) begin
      if (bq_load[e]) begin
        bq_r[e] <= bq_in;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int w = 0; w < WORDS; w++) begin
      if (rd_wait_r[w][1]) begin
        bq_res_r[rd_idx_r[w][1]][w] <= i_spr_rdata[w];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bq_wr_r   <= '0;
      bq_rd_r   <= '0;
      bq_have_r <= '0;
    end else if (i_clear) begin
      bq_wr_r   <= '0;
      bq_rd_r   <= '0;
      bq_have_r <= '0;
    end else begin
      if (in_accept) begin
        bq_wr_r <= bq_wr_r + 1'b1;
        // An FP16 beat reads one residual word
        bq_have_r[bq_wr_r[AW-1:0]] <= {~bq_in.res_en | bq_in.fp16, ~bq_in.res_en};
      end
      for (int w = 0; w < WORDS; w++) begin
        if (rd_wait_r[w][1]) begin
          bq_have_r[rd_idx_r[w][1]][w] <= 1'b1;
        end
      end
      if (launch) begin
        bq_rd_r <= bq_rd_r + 1'b1;
      end
    end
  end

  // Request the residual words of each queued beat
  always_comb begin
    for (int w = 0; w < WORDS; w++) begin
      rq_more[w] = rq_ptr_r[w] != bq_wr_r;
      rq_load[w] = rq_more[w] & (~rq_valid_r[w] | i_spr_gnt[w]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rq_ptr_r   <= '0;
      rq_valid_r <= '0;
      rd_wait_r  <= '0;
    end else if (i_clear) begin
      rq_ptr_r   <= '0;
      rq_valid_r <= '0;
      rd_wait_r  <= '0;
    end else begin
      for (int w = 0; w < WORDS; w++) begin
        if (rq_load[w]) begin
          rq_ptr_r[w]   <= rq_ptr_r[w] + 1'b1;
          rq_valid_r[w] <= rq_entry[w].res_en & ((w == 0) | ~rq_entry[w].fp16);
        end else if (i_spr_gnt[w]) begin
          rq_valid_r[w] <= 1'b0;
        end
        rd_wait_r[w] <= {rd_wait_r[w][0], rq_valid_r[w] & i_spr_gnt[w]};
      end
    end
  end

  // The second word of a row beat is the next word, of a quad beat the next row
  always_comb begin
    for (int w = 0; w < WORDS; w++) begin
      rq_entry[w] = bq_r[rq_ptr_r[w][AW-1:0]];
      rq_next_addr[w] = i_res_base[rq_entry[w].beat.ctx] + rq_entry[w].res_offset;
      if (w != 0) begin
        rq_next_addr[w] = rq_next_addr[w]
            + (rq_entry[w].beat.quad ? spad_addr_t'(i_res_pitch[rq_entry[w].beat.ctx])
                                     : spad_addr_t'(1));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int w = 0; w < WORDS; w++) begin
      if (rq_load[w]) begin
        rq_idx_r[w]  <= rq_ptr_r[w][AW-1:0];
        rq_addr_r[w] <= rq_next_addr[w];
      end
      rd_idx_r[w] <= {rd_idx_r[w][0], rq_idx_r[w]};
    end
  end

  assign o_spr_valid = rq_valid_r;
  assign o_spr_addr = rq_addr_r;

  // Launch the head beat once its residual and context are in
  assign head_idx = bq_rd_r[AW-1:0];
  assign head = bq_r[head_idx].beat;
  assign head_fp16 = bq_r[head_idx].fp16;
  assign head_odd = bq_r[head_idx].res_odd;
  // A beat without residual has both words at once, so it also waits until both
  // request lanes have passed it, or a lagging lane would revisit its slot.
  assign launch = ~bq_empty & (&bq_have_r[head_idx]) & (rq_ptr_r[0] != bq_rd_r)
      & (rq_ptr_r[1] != bq_rd_r) & i_ctx_ready[head.ctx] & i_room & format_ok;

  // The FP16 words take longer to pack than the INT8 words. A beat of the other
  // format waits until the lanes and both packers are empty, so the output
  // queue keeps the beat order.
  assign format_ok = (head_fp16 == last_fp16_r) | (i_drained & ~issue_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_fp16_r <= 1'b0;
      issue_r <= 1'b0;
    end else if (i_clear) begin
      last_fp16_r <= 1'b0;
      issue_r <= 1'b0;
    end else begin
      if (launch) begin
        last_fp16_r <= head_fp16;
      end
      issue_r <= launch;
    end
  end

  // Register the head beat and its residual words, so that the read select
  // and its fan-out end at registers instead of the lane adders. A stride-2
  // F(2x2) beat at an odd pixel has its pixels half a word up, so they move
  // down here and pixel p always leaves in half p.
  always_ff @(posedge i_clk) begin
    beat_r <= head;
    if (head_odd) begin
      res_r[0] <= {bq_res_r[head_idx][1][63:0], bq_res_r[head_idx][0][127:64]};
      res_r[1] <= {bq_res_r[head_idx][1][127:64], bq_res_r[head_idx][1][127:64]};
    end else begin
      for (int w = 0; w < WORDS; w++) begin
        res_r[w] <= bq_res_r[head_idx][w];
      end
    end
  end

  assign o_accept = in_accept;
  assign o_launch = launch;
  assign o_launch_ctx = head.ctx;
  assign o_issue = issue_r;
  assign o_beat = beat_r;
  assign o_res = res_r;
  assign o_empty = bq_empty & ~issue_r & (rq_valid_r == '0) & (rd_wait_r == '0);

`ifndef SYNTHESIS
  // Upstream beats hold while stalled
  property p_drain_hold;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_drain_valid && !o_drain_ready |=> i_drain_valid && $stable(
        i_drain
    );
  endproperty
  a_drain_hold :
  assert property (p_drain_hold);

  property p_bq_room;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) in_accept |-> !bq_full;
  endproperty
  a_bq_room :
  assert property (p_bq_room);

  // Every granted read returns exactly once
  property p_read_return;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_spr_rvalid == {rd_wait_r[1][1], rd_wait_r[0][1]};
  endproperty
  a_read_return :
  assert property (p_read_return);

  property p_fp16_one_word;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    rq_load[1] && rq_entry[1].fp16 |=> !rq_valid_r[1];
  endproperty
  a_fp16_one_word :
  assert property (p_fp16_one_word);
`endif

endmodule
