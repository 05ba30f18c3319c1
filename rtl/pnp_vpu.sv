// Vector post-processing

module pnp_vpu
  import pnp_pkg::*;
  import pnp_fp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_drain_valid,
    input drain_t i_drain,
    output logic o_drain_ready,
    input logic i_wsum_valid,
    input logic i_wsum_buf,
    input wsums_t i_wsum,
    output logic o_wsum_ready,
    output logic o_pbr_valid,
    output pbuf_addr_t o_pbr_addr,
    input pbuf_word_t i_pbr_rdata,
    input logic i_pbr_rvalid,
    // verilator lint_off UNUSEDSIGNAL
    // Lanes 2 and 3 of each scratchpad port are held idle
    output logic [VPU_WR_PORTS-1:0] o_spw_valid,
    output spad_addr_t [VPU_WR_PORTS-1:0] o_spw_addr,
    output spad_word_t [VPU_WR_PORTS-1:0] o_spw_data,
    input logic [VPU_WR_PORTS-1:0] i_spw_gnt,
    output logic [VPU_RD_PORTS-1:0] o_spr_valid,
    output spad_addr_t [VPU_RD_PORTS-1:0] o_spr_addr,
    input logic [VPU_RD_PORTS-1:0] i_spr_gnt,
    input spad_word_t [VPU_RD_PORTS-1:0] i_spr_rdata,
    input logic [VPU_RD_PORTS-1:0] i_spr_rvalid,
    // verilator lint_on UNUSEDSIGNAL
    output logic o_job_done_valid,
    output job_t o_job_done,
    input logic i_clear,
    output logic o_idle
);

  localparam int unsigned CTXS = 2;
  localparam int unsigned WORDS = 2;
  localparam int unsigned BQ_DEPTH = 8;
  localparam int unsigned BQ_AW = $clog2(BQ_DEPTH);
  localparam int unsigned LAT = 15;
  localparam int unsigned OQ_DEPTH = 32;
  localparam int unsigned OQ_AW = $clog2(OQ_DEPTH);
  localparam int unsigned PAR_WORDS = 4;
  localparam int unsigned CORR_W = 35;
  localparam int unsigned X_W = 13;
  localparam int unsigned Y_W = 11;

  typedef logic signed [7:0] byte_t;
  typedef byte_t [LANES-1:0] pixel_t;
  typedef pixel_t [DRAIN_PX-1:0] pixels_t;

  // Beat waiting for its residual words and its context
  typedef struct packed {
    acc_t [DRAIN_PX-1:0][LANES-1:0] data;
    logic [X_W-1:0] x;
    logic [Y_W-1:0] y;
    logic quad;
    logic last;
    logic ctx;
    logic fp16;
    logic res_en;
    spad_addr_t res_offset;
  } bq_t;

  // Output words of one beat
  typedef struct packed {
    logic [WORDS-1:0] valid;
    spad_addr_t [WORDS-1:0] addr;
    spad_word_t [WORDS-1:0] data;
    logic last;
    logic ctx;
  } oq_t;

  typedef enum logic [1:0] {
    SETUP_IDLE,
    SETUP_READ,
    SETUP_WAIT
  } setup_e;

  // Job contexts
  job_t ctx_job_r[CTXS];
  logic [CTXS-1:0] ctx_busy_r;
  logic [CTXS-1:0] ctx_ready_r;
  logic signed [31:0] ctx_bias_r[CTXS][LANES];
  logic signed [31:0] ctx_mult_r[CTXS][LANES];
  logic [5:0] ctx_shift_r[CTXS][LANES];
  logic signed [CORR_W-1:0] ctx_corr_r[CTXS][LANES];
  spad_addr_t ctx_res_base_r[CTXS];
  spad_addr_t ctx_out_base_r[CTXS];
  logic ctx_alloc_r;
  logic claim_ctx_r;
  logic claimed_r;
  logic in_ctx_r;

  // Setup of a context: parameter reads, weight sums, correction terms
  setup_e setup_r;
  logic setup_ctx_r;
  logic [$clog2(PAR_WORDS)-1:0] par_rd_r;
  logic [$clog2(PAR_WORDS):0] par_got_r;
  logic signed [CORR_W-1:0] zp_term_r[LANES];
  logic signed [7:0] zp_op_r;
  wsums_t wsum_op_r;
  logic zp_ready_r;
  wsums_t wsum_r[2];
  logic [1:0] wsum_full_r;
  logic setup_buf;
  logic take_wsum;
  logic wsum_taken_r;
  logic setup_done;

  // Beat queue and residual requests
  bq_t [BQ_DEPTH-1:0] bq_r;
  logic [BQ_DEPTH-1:0] bq_load;
  spad_word_t bq_res_r[BQ_DEPTH][WORDS];
  logic [BQ_DEPTH-1:0][WORDS-1:0] bq_have_r;
  logic [BQ_AW:0] bq_wr_r;
  logic [BQ_AW:0] bq_rd_r;
  logic [WORDS-1:0][BQ_AW:0] rq_ptr_r;
  logic [WORDS-1:0] rq_valid_r;
  spad_addr_t [WORDS-1:0] rq_addr_r;
  logic [WORDS-1:0][BQ_AW-1:0] rq_idx_r;
  logic [WORDS-1:0][1:0] rd_wait_r;
  logic [WORDS-1:0][1:0][BQ_AW-1:0] rd_idx_r;
  logic in_accept;
  logic in_claim;
  logic bq_full;
  logic bq_empty;
  bq_t bq_in;
  logic [BQ_AW-1:0] head_idx;
  acc_t [DRAIN_PX-1:0][LANES-1:0] head_data;
  logic [X_W-1:0] head_x;
  logic [Y_W-1:0] head_y;
  logic head_quad;
  logic head_last;
  logic head_ctx;
  logic head_fp16;
  logic [WORDS-1:0] rq_more;
  logic [WORDS-1:0] rq_load;
  bq_t rq_entry[WORDS];
  spad_addr_t [WORDS-1:0] rq_next_addr;

  // Lane pipeline control
  logic launch;
  logic [LAT:1] pv_r;
  logic [LAT:0] pctx;
  logic [LAT:1] pctx_r;
  logic signed [31:0] lane_mult_r[LANES];
  logic [X_W-1:0] px_r[LAT+1];
  logic [Y_W-1:0] py_r[LAT+1];
  logic [LAT:1] pquad_r;
  logic [LAT:1] plast_r;
  spad_addr_t prow_r[LAT+1];
  logic [Y_W-1:0] launch_row;
  logic [OQ_AW:0] credit_r;
  pixels_t lane_q;
  pixels_t lane_res;
  logic [LANES-1:0][15:0] lane_q16;
  logic [LANES-1:0][15:0] lane_res16;
  logic last_fp16_r;
  logic format_ok;

  // Packing and the output queue
  logic pack_valid;
  logic pack8_valid;
  oq_t pack8;
  logic pack16_valid;
  logic pack16_word_valid;
  spad_addr_t pack16_addr;
  spad_word_t pack16_data;
  logic pack16_last;
  logic pack16_ctx;
  logic pack16_busy;
  oq_t [OQ_DEPTH-1:0] oq_r;
  logic [OQ_DEPTH-1:0] oq_load;
  logic [OQ_AW:0] oq_wr_r;
  logic [OQ_AW:0] oq_rd_r;
  logic [WORDS-1:0] oq_done_r;
  oq_t pack;
  oq_t oq_head;
  logic oq_empty;
  logic oq_pop;
  logic job_done_valid_r;
  job_t job_done_r;

  // Per-stage context fields
  job_t stage_job[LAT+1];

  // Both lane kinds end at stage LAT
  if (LAT != 3 + 2 * FP_ADD_LAT + 2 * FP_MUL_LAT) begin : g_lat_check
    $error("FP16 lane stages do not add up to LAT");
  end

  always_comb begin
    for (int k = 0; k <= LAT; k++) begin
      stage_job[k] = ctx_job_r[pctx[k]];
    end
  end

  // Claim a context as soon as a job's first beat shows, then accept its beats
  assign bq_full = (bq_wr_r[BQ_AW] != bq_rd_r[BQ_AW]) && (bq_wr_r[BQ_AW-1:0] == bq_rd_r[BQ_AW-1:0]);
  assign bq_empty = bq_wr_r == bq_rd_r;
  assign in_claim = i_drain_valid & i_drain.first & ~claimed_r & (setup_r == SETUP_IDLE)
      & ~ctx_busy_r[ctx_alloc_r];
  assign o_drain_ready = ~bq_full & (~i_drain.first | claimed_r);
  assign in_accept = i_drain_valid & o_drain_ready;

  always_comb begin
    bq_in.data = i_drain.data;
    bq_in.x = i_drain.x;
    bq_in.y = i_drain.y;
    bq_in.quad = i_drain.quad;
    bq_in.last = i_drain.last;
    bq_in.ctx = i_drain.first ? claim_ctx_r : in_ctx_r;
    bq_in.fp16 = i_drain.job.fp16;
    bq_in.res_en = i_drain.job.post.res_en;
    bq_in.res_offset = spad_addr_t'(i_drain.y * i_drain.job.res_region.row_pitch)
        + (i_drain.job.fp16 ? spad_addr_t'(i_drain.x) : spad_addr_t'(i_drain.x[X_W-1:1]));
  end

  // Write the beat queue as separate registers
  always_comb begin
    for (int e = 0; e < BQ_DEPTH; e++) begin
      bq_load[e] = in_accept & (bq_wr_r[BQ_AW-1:0] == BQ_AW'(e));
    end
  end

  for (genvar e = 0; e < BQ_DEPTH; e++) begin : g_bq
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
      bq_wr_r <= '0;
      bq_rd_r <= '0;
      bq_have_r <= '0;
      ctx_alloc_r <= 1'b0;
      claim_ctx_r <= 1'b0;
      claimed_r <= 1'b0;
      in_ctx_r <= 1'b0;
    end else if (i_clear) begin
      bq_wr_r <= '0;
      bq_rd_r <= '0;
      bq_have_r <= '0;
      ctx_alloc_r <= 1'b0;
      claim_ctx_r <= 1'b0;
      claimed_r <= 1'b0;
      in_ctx_r <= 1'b0;
    end else begin
      if (in_accept) begin
        bq_wr_r <= bq_wr_r + 1'b1;
        // An FP16 beat reads one residual word
        bq_have_r[bq_wr_r[BQ_AW-1:0]] <= {~bq_in.res_en | bq_in.fp16, ~bq_in.res_en};
      end
      for (int w = 0; w < WORDS; w++) begin
        if (rd_wait_r[w][1]) begin
          bq_have_r[rd_idx_r[w][1]][w] <= 1'b1;
        end
      end
      if (launch) begin
        bq_rd_r <= bq_rd_r + 1'b1;
      end
      if (in_claim) begin
        ctx_alloc_r <= ~ctx_alloc_r;
        claim_ctx_r <= ctx_alloc_r;
        claimed_r   <= 1'b1;
      end else if (in_accept && i_drain.first) begin
        claimed_r <= 1'b0;
        in_ctx_r  <= claim_ctx_r;
      end
    end
  end

  // Record the job fields and region bases of the claimed context
  always_ff @(posedge i_clk) begin
    if (in_claim) begin
      ctx_job_r[ctx_alloc_r] <= i_drain.job;
      ctx_res_base_r[ctx_alloc_r] <= i_drain.job.res_region.base
          + spad_addr_t'(i_drain.job.res_plane * i_drain.job.res_region.plane_pitch);
      ctx_out_base_r[ctx_alloc_r] <= i_drain.job.out_region.base
          + spad_addr_t'(i_drain.job.out_plane * i_drain.job.out_region.plane_pitch);
    end
  end

  // Take the weight sums of each accumulator buffer
  assign o_wsum_ready = ~wsum_full_r[i_wsum_buf];
  assign setup_buf = ctx_job_r[setup_ctx_r].buffer;
  // Every job takes one weight-sum word; an FP16 job ignores its value
  assign take_wsum = ((setup_r == SETUP_READ) | (setup_r == SETUP_WAIT)) & ~wsum_taken_r
      & wsum_full_r[setup_buf];
  assign setup_done = (setup_r == SETUP_WAIT) & zp_ready_r & (par_got_r == ($clog2(
      PAR_WORDS
  ) + 1)'(PAR_WORDS));

  always_ff @(posedge i_clk) begin
    if (i_wsum_valid && o_wsum_ready) begin
      wsum_r[i_wsum_buf] <= i_wsum;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wsum_full_r <= '0;
    end else if (i_clear) begin
      wsum_full_r <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (i_wsum_valid && o_wsum_ready && i_wsum_buf == 1'(b)) begin
          wsum_full_r[b] <= 1'b1;
        end else if (take_wsum && setup_buf == 1'(b)) begin
          wsum_full_r[b] <= 1'b0;
        end
      end
    end
  end

  // Read the eight parameter records while ZP_IN * wsum forms
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_r <= SETUP_IDLE;
      setup_ctx_r <= 1'b0;
      par_rd_r <= '0;
      par_got_r <= '0;
      wsum_taken_r <= 1'b0;
      zp_ready_r <= 1'b0;
    end else if (i_clear) begin
      setup_r <= SETUP_IDLE;
      setup_ctx_r <= 1'b0;
      par_rd_r <= '0;
      par_got_r <= '0;
      wsum_taken_r <= 1'b0;
      zp_ready_r <= 1'b0;
    end else begin
      if (i_pbr_rvalid) begin
        par_got_r <= par_got_r + 1'b1;
      end
      if (take_wsum) begin
        wsum_taken_r <= 1'b1;
      end
      zp_ready_r <= wsum_taken_r;
      case (setup_r)
        SETUP_IDLE: begin
          if (in_claim) begin
            setup_r <= SETUP_READ;
            setup_ctx_r <= ctx_alloc_r;
            par_rd_r <= '0;
            par_got_r <= '0;
            wsum_taken_r <= 1'b0;
            zp_ready_r <= 1'b0;
          end
        end
        SETUP_READ: begin
          par_rd_r <= par_rd_r + 1'b1;
          if (par_rd_r == $clog2(PAR_WORDS)'(PAR_WORDS - 1)) begin
            setup_r <= SETUP_WAIT;
          end
        end
        default: begin
          if (setup_done) begin
            setup_r <= SETUP_IDLE;
          end
        end
      endcase
    end
  end

  assign o_pbr_valid = setup_r == SETUP_READ;
  assign o_pbr_addr = {
    ctx_job_r[setup_ctx_r].par_half, ctx_job_r[setup_ctx_r].par_word + 7'(par_rd_r)
  };

  // Bias, multiplier and shift of records 2w and 2w + 1, then bias - ZP_IN * wsum
  always_ff @(posedge i_clk) begin
    if (i_pbr_rvalid) begin
      for (int h = 0; h < 2; h++) begin
        ctx_bias_r[setup_ctx_r][2*par_got_r[1:0]+h]  <= i_pbr_rdata[128*h+:32];
        ctx_mult_r[setup_ctx_r][2*par_got_r[1:0]+h]  <= i_pbr_rdata[128*h+32+:32];
        ctx_shift_r[setup_ctx_r][2*par_got_r[1:0]+h] <= i_pbr_rdata[128*h+64+:6];
      end
    end
    // Register the operands first, because the context and buffer selects
    // ahead of the product miss the clock in the whole design
    if (take_wsum) begin
      zp_op_r   <= ctx_job_r[setup_ctx_r].post.zp_in;
      wsum_op_r <= wsum_r[setup_buf];
    end
    if (wsum_taken_r && !zp_ready_r) begin
      for (int o = 0; o < LANES; o++) begin
        zp_term_r[o] <= CORR_W'(zp_op_r) * CORR_W'(wsum_op_r[o]);
      end
    end
    if (setup_done) begin
      for (int o = 0; o < LANES; o++) begin
        ctx_corr_r[setup_ctx_r][o] <= CORR_W'(ctx_bias_r[setup_ctx_r][o]) - zp_term_r[o];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_busy_r  <= '0;
      ctx_ready_r <= '0;
    end else if (i_clear) begin
      ctx_busy_r  <= '0;
      ctx_ready_r <= '0;
    end else begin
      for (int c = 0; c < CTXS; c++) begin
        if (in_claim && ctx_alloc_r == 1'(c)) begin
          ctx_busy_r[c] <= 1'b1;
        end else if (oq_pop && oq_head.last && oq_head.ctx == 1'(c)) begin
          ctx_busy_r[c] <= 1'b0;
        end
        if (setup_done && setup_ctx_r == 1'(c)) begin
          ctx_ready_r[c] <= 1'b1;
        end else if (oq_pop && oq_head.last && oq_head.ctx == 1'(c)) begin
          ctx_ready_r[c] <= 1'b0;
        end
      end
    end
  end

  // Request the residual words of each queued beat, one lane per word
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
      rq_entry[w] = bq_r[rq_ptr_r[w][BQ_AW-1:0]];
      rq_next_addr[w] = ctx_res_base_r[rq_entry[w].ctx] + rq_entry[w].res_offset;
      if (w != 0) begin
        rq_next_addr[w] = rq_next_addr[w]
            + (rq_entry[w].quad ? ctx_job_r[rq_entry[w].ctx].res_region.row_pitch : spad_addr_t'(1));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int w = 0; w < WORDS; w++) begin
      if (rq_load[w]) begin
        rq_idx_r[w]  <= rq_ptr_r[w][BQ_AW-1:0];
        rq_addr_r[w] <= rq_next_addr[w];
      end
      rd_idx_r[w] <= {rd_idx_r[w][0], rq_idx_r[w]};
    end
  end

  always_comb begin
    o_spr_valid = '0;
    o_spr_addr  = '0;
    for (int w = 0; w < WORDS; w++) begin
      o_spr_valid[w] = rq_valid_r[w];
      o_spr_addr[w]  = rq_addr_r[w];
    end
  end

  // Launch the head beat once its residual and context are in
  assign head_idx = bq_rd_r[BQ_AW-1:0];
  assign head_data = bq_r[head_idx].data;
  assign head_x = bq_r[head_idx].x;
  assign head_y = bq_r[head_idx].y;
  assign head_quad = bq_r[head_idx].quad;
  assign head_last = bq_r[head_idx].last;
  assign head_ctx = bq_r[head_idx].ctx;
  assign head_fp16 = bq_r[head_idx].fp16;
  // A beat without residual has both words at once, so it also waits until both
  // request lanes have passed it, or a lagging lane would revisit its slot.
  assign launch = ~bq_empty & (&bq_have_r[head_idx]) & (rq_ptr_r[0] != bq_rd_r)
      & (rq_ptr_r[1] != bq_rd_r) & ctx_ready_r[head_ctx] & (credit_r != (OQ_AW + 1)'(OQ_DEPTH))
      & format_ok;

  // The FP16 words take longer to pack than the INT8 words. A beat of the other
  // format waits until the lanes and both packers are empty, so the output
  // queue keeps the beat order.
  assign format_ok = (head_fp16 == last_fp16_r) | ((pv_r == '0) & ~pack8_valid & ~pack16_busy);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_fp16_r <= 1'b0;
    end else if (i_clear) begin
      last_fp16_r <= 1'b0;
    end else if (launch) begin
      last_fp16_r <= head_fp16;
    end
  end

  always_comb begin
    for (int p = 0; p < DRAIN_PX; p++) begin
      for (int l = 0; l < LANES; l++) begin
        lane_res[p][l] = bq_res_r[bq_rd_r[BQ_AW-1:0]][p/2][64*(p%2)+8*l+:8];
      end
    end
    for (int l = 0; l < LANES; l++) begin
      lane_res16[l] = bq_res_r[bq_rd_r[BQ_AW-1:0]][0][16*l+:16];
    end
  end

  // Pipeline flags and coordinates beside the lanes
  assign pctx = {pctx_r, head_ctx};
  assign launch_row = ctx_job_r[head_ctx].post.pool != POOL_NONE ? head_y >> 1 : head_y;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pv_r <= '0;
    end else if (i_clear) begin
      pv_r <= '0;
    end else begin
      pv_r <= {pv_r[LAT-1:1], launch};
    end
  end

  always_ff @(posedge i_clk) begin
    pctx_r <= {pctx_r[LAT-1:1], head_ctx};
    pquad_r <= {pquad_r[LAT-1:1], head_quad};
    plast_r <= {plast_r[LAT-1:1], head_last};
    px_r[1] <= head_x;
    py_r[1] <= head_y;
    prow_r[1] <= spad_addr_t'(launch_row * ctx_job_r[head_ctx].out_region.row_pitch);
    for (int k = 2; k <= LAT; k++) begin
      px_r[k]   <= px_r[k-1];
      py_r[k]   <= py_r[k-1];
      prow_r[k] <= prow_r[k-1];
    end
    prow_r[2] <= ctx_out_base_r[pctx[1]] + prow_r[1];
  end

  // Select the stage-2 multipliers a cycle early, so that the context select
  // and its fan-out stay off the path into the partial products
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      lane_mult_r[l] <= ctx_mult_r[pctx[1]][l];
    end
  end

  // Arithmetic lanes
  for (genvar p = 0; p < DRAIN_PX; p++) begin : g_pixel
    for (genvar l = 0; l < LANES; l++) begin : g_lane
      pnp_vpu_lane u_lane (
          .i_clk(i_clk),
          .i_acc(head_data[p][l]),
          .i_res(lane_res[p][l]),
          .i_corr(ctx_corr_r[pctx[0]][l]),
          .i_zp_res(stage_job[0].post.zp_res),
          .i_res_mult(stage_job[1].post.res_mult),
          .i_mult(lane_mult_r[l]),
          .i_res_shift_first(stage_job[3].post.res_shift),
          .i_res_shift_last(stage_job[4].post.res_shift),
          .i_shift_first(ctx_shift_r[pctx[6]][l]),
          .i_shift_last(ctx_shift_r[pctx[7]][l]),
          .i_res_en(stage_job[8].post.res_en),
          .i_leaky_mult(stage_job[9].post.leaky_mult),
          .i_leaky_shift_first(stage_job[11].post.leaky_shift),
          .i_leaky_shift_last(stage_job[12].post.leaky_shift),
          .i_act(stage_job[12].post.act),
          .i_relu6_max(stage_job[12].post.relu6_max),
          .i_zp_out(stage_job[13].post.zp_out),
          .i_keep(stage_job[13].out_mask[l]),
          .o_q(lane_q[p][l])
      );
    end
  end

  // FP16 lanes: the pixel of data[0], FP32 bits in [31:0]
  for (genvar l = 0; l < LANES; l++) begin : g_fp_lane
    pnp_vpu_fp_lane u_fp_lane (
        .i_clk(i_clk),
        .i_y(head_data[0][l][31:0]),
        .i_bias(ctx_bias_r[pctx[0]][l]),
        .i_res(lane_res16[l]),
        .i_res_scale(stage_job[0].post.fp_res_scale),
        .i_scale(ctx_mult_r[pctx[FP_ADD_LAT]][l]),
        .i_res_en(stage_job[1+FP_ADD_LAT+FP_MUL_LAT].post.res_en),
        .i_leaky(stage_job[2*FP_ADD_LAT+FP_MUL_LAT].post.fp_leaky),
        .i_act(stage_job[LAT-2].post.act),
        .i_keep(stage_job[LAT-1].out_mask[l]),
        .o_q(lane_q16[l])
    );
  end

  // Pack pixels into output words, pooling where asked
  pnp_vpu_pack u_pack (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_valid(pv_r[LAT] & ~stage_job[LAT].fp16),
      .i_q(lane_q),
      .i_pair(px_r[LAT][X_W-1:1]),
      .i_row_odd(py_r[LAT][0]),
      .i_quad(pquad_r[LAT]),
      .i_last(plast_r[LAT]),
      .i_ctx(pctx_r[LAT]),
      .i_row_addr(prow_r[LAT]),
      .i_pool(stage_job[LAT].post.pool),
      .i_row_pitch(stage_job[LAT].out_region.row_pitch),
      .i_tile_cols(stage_job[LAT].tile_cols),
      .o_valid(pack8_valid),
      .o_word_valid(pack8.valid),
      .o_addr(pack8.addr),
      .o_data(pack8.data),
      .o_last(pack8.last),
      .o_ctx(pack8.ctx)
  );

  pnp_vpu_pool u_pool (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_valid(pv_r[LAT] & stage_job[LAT].fp16),
      .i_q(lane_q16),
      .i_x(px_r[LAT]),
      .i_row_odd(py_r[LAT][0]),
      .i_last(plast_r[LAT]),
      .i_ctx(pctx_r[LAT]),
      .i_row_addr(prow_r[LAT]),
      .i_pool(stage_job[LAT].post.pool),
      .o_valid(pack16_valid),
      .o_word_valid(pack16_word_valid),
      .o_addr(pack16_addr),
      .o_data(pack16_data),
      .o_last(pack16_last),
      .o_ctx(pack16_ctx),
      .o_busy(pack16_busy)
  );

  // Only one packer holds beats at a time
  assign pack_valid = pack8_valid | pack16_valid;

  always_comb begin
    pack = pack8;
    if (pack16_valid) begin
      pack.valid = {1'b0, pack16_word_valid};
      pack.addr  = {spad_addr_t'(0), pack16_addr};
      pack.data  = {spad_word_t'(0), pack16_data};
      pack.last  = pack16_last;
      pack.ctx   = pack16_ctx;
    end
  end

  // Output queue, one entry per beat, each word on its own write lane
  assign oq_empty = oq_wr_r == oq_rd_r;
  assign oq_head  = oq_r[oq_rd_r[OQ_AW-1:0]];
  assign oq_pop   = ~oq_empty & (&(~oq_head.valid | oq_done_r | i_spw_gnt[WORDS-1:0]));

  // Write the output queue as separate registers
  always_comb begin
    for (int e = 0; e < OQ_DEPTH; e++) begin
      oq_load[e] = pack_valid & (oq_wr_r[OQ_AW-1:0] == OQ_AW'(e));
    end
  end

  for (genvar e = 0; e < OQ_DEPTH; e++) begin : g_oq
    always_ff @(posedge i_clk) begin
      if (oq_load[e]) begin
        oq_r[e] <= pack;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      oq_wr_r <= '0;
      oq_rd_r <= '0;
      oq_done_r <= '0;
      credit_r <= '0;
      job_done_valid_r <= 1'b0;
    end else if (i_clear) begin
      oq_wr_r <= '0;
      oq_rd_r <= '0;
      oq_done_r <= '0;
      credit_r <= '0;
      job_done_valid_r <= 1'b0;
    end else begin
      if (pack_valid) begin
        oq_wr_r <= oq_wr_r + 1'b1;
      end
      if (oq_pop) begin
        oq_rd_r   <= oq_rd_r + 1'b1;
        oq_done_r <= '0;
      end else begin
        oq_done_r <= oq_done_r | (o_spw_valid[WORDS-1:0] & i_spw_gnt[WORDS-1:0]);
      end
      credit_r <= credit_r + (OQ_AW + 1)'(launch) - (OQ_AW + 1)'(oq_pop);
      job_done_valid_r <= oq_pop & oq_head.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (oq_pop && oq_head.last) begin
      job_done_r <= ctx_job_r[oq_head.ctx];
    end
  end

  always_comb begin
    o_spw_valid = '0;
    o_spw_addr  = '0;
    o_spw_data  = '0;
    for (int w = 0; w < WORDS; w++) begin
      o_spw_valid[w] = ~oq_empty & oq_head.valid[w] & ~oq_done_r[w];
      o_spw_addr[w]  = oq_head.addr[w];
      o_spw_data[w]  = oq_head.data[w];
    end
  end

  assign o_job_done_valid = job_done_valid_r;
  assign o_job_done = job_done_r;

  assign o_idle = bq_empty & (pv_r == '0) & oq_empty & (setup_r == SETUP_IDLE) & ~claimed_r & (rq_valid_r == '0)
      & (rd_wait_r == '0) & (ctx_busy_r == '0) & ~pack8_valid & ~pack16_busy;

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

  property p_wsum_hold;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_wsum_valid && !o_wsum_ready |=> i_wsum_valid && $stable(
        i_wsum
    ) && $stable(
        i_wsum_buf
    );
  endproperty
  a_wsum_hold :
  assert property (p_wsum_hold);

  // Scratchpad requests wait unchanged for their grant
  for (genvar w = 0; w < WORDS; w++) begin : g_port_checks
    property p_write_hold;
      @(posedge i_clk) disable iff (!i_rst_n || i_clear)
      o_spw_valid[w] && !i_spw_gnt[w] |=>
        o_spw_valid[w] && $stable(
          o_spw_addr[w]
      ) && $stable(
          o_spw_data[w]
      );
    endproperty
    a_write_hold :
    assert property (p_write_hold);

    property p_read_hold;
      @(posedge i_clk) disable iff (!i_rst_n || i_clear)
      o_spr_valid[w] && !i_spr_gnt[w] |=> o_spr_valid[w] && $stable(
          o_spr_addr[w]
      );
    endproperty
    a_read_hold :
    assert property (p_read_hold);

    // Every granted read returns exactly once
    property p_read_return;
      @(posedge i_clk) disable iff (!i_rst_n || i_clear) i_spr_rvalid[w] == rd_wait_r[w][1];
    endproperty
    a_read_return :
    assert property (p_read_return);
  end

  // No output word is dropped
  property p_oq_room;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    pack_valid |-> (oq_wr_r - oq_rd_r) < (OQ_AW + 1)'(OQ_DEPTH) || oq_pop;
  endproperty
  a_oq_room :
  assert property (p_oq_room);

  property p_bq_room;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) in_accept |-> !bq_full;
  endproperty
  a_bq_room :
  assert property (p_bq_room);

  // One job at a time per accumulator buffer
  property p_one_job_per_buffer;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    in_claim && ctx_busy_r[~ctx_alloc_r] |-> ctx_job_r[~ctx_alloc_r].buffer != i_drain.job.buffer;
  endproperty
  a_one_job_per_buffer :
  assert property (p_one_job_per_buffer);

  // The first beat accepted is the one that claimed its context
  property p_claim_then_accept;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    in_claim |=> i_drain_valid && i_drain.first && $stable(
        i_drain.job
    );
  endproperty
  a_claim_then_accept :
  assert property (p_claim_then_accept);

  // A job starts with its first beat, and parameter words come only when read
  property p_first_opens_job;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    in_accept |-> i_drain.first ? claimed_r : ctx_busy_r[in_ctx_r] && !claimed_r;
  endproperty
  a_first_opens_job :
  assert property (p_first_opens_job);

  property p_param_return;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_pbr_rvalid |-> (setup_r == SETUP_READ || setup_r == SETUP_WAIT) && par_got_r < ($clog2(
        PAR_WORDS
    ) + 1)'(PAR_WORDS);
  endproperty
  a_param_return :
  assert property (p_param_return);

  property p_direct_pool_pairs;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    in_claim && !i_drain.job.fp16 && !i_drain.quad && i_drain.job.post.pool != POOL_NONE |->
      i_drain.job.pool_pairs;
  endproperty
  a_direct_pool_pairs :
  assert property (p_direct_pool_pairs);

  // Beats of both formats never meet in the packers
  property p_one_format;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) !(pack8_valid && pack16_busy);
  endproperty
  a_one_format :
  assert property (p_one_format);

  property p_fp16_one_word;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    rq_load[1] && rq_entry[1].fp16 |=> !rq_valid_r[1];
  endproperty
  a_fp16_one_word :
  assert property (p_fp16_one_word);

  property p_clear_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_clear |-> o_idle && !i_drain_valid;
  endproperty
  a_clear_when_idle :
  assert property (p_clear_when_idle);
`endif

endmodule
