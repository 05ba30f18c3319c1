// Vector post-processing

module pnp_vpu
  import pnp_pkg::*;
  import pnp_fp_pkg::*;
  import pnp_vpu_pkg::*;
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

  localparam int unsigned LAT = 19;

  typedef logic signed [7:0] byte_t;
  typedef byte_t [LANES-1:0] pixel_t;
  typedef pixel_t [DRAIN_PX-1:0] pixels_t;

  // Job contexts
  job_t [CTXS-1:0] ctx_job;
  logic [CTXS-1:0] ctx_ready;
  lane_words_t [CTXS-1:0] ctx_bias;
  lane_words_t [CTXS-1:0] ctx_mult;
  lane_shifts_t [CTXS-1:0] ctx_shift;
  lane_corrs_t [CTXS-1:0] ctx_corr;
  spad_addr_t [CTXS-1:0] ctx_res_base;
  spad_addr_t [CTXS-1:0] ctx_out_base;
  logic [CTXS-1:0][15:0] ctx_res_pitch;
  logic [CTXS-1:0] ctx_busy;
  logic setup_idle;
  logic ctx_alloc_r;
  logic claim_ctx_r;
  logic claimed_r;
  logic in_ctx_r;
  logic in_claim;
  logic in_accept;

  // Beat queue
  logic bq_empty;
  logic launch;
  logic launch_ctx;
  logic issue;
  beat_t beat;
  spad_word_t [WORDS-1:0] beat_res;
  logic drained;

  // Lane pipeline control
  logic [LAT:1] pv_r;
  logic [LAT:0] pctx;
  logic [LAT:1] pctx_r;
  logic [X_W-1:0] px_r[LAT+1];
  logic [Y_W-1:0] py_r[LAT+1];
  logic [LAT:1] pquad_r;
  logic [LAT:1] plast_r;
  spad_addr_t prow_r[LAT+1];
  logic [Y_W-1:0] launch_row;
  pixels_t lane_q;
  pixels_t lane_res;
  logic [LANES-1:0][15:0] lane_q16;
  logic [LANES-1:0][15:0] lane_res16;

  // Lane settings, each taken a cycle ahead of its stage. The settings that
  // every lane reads have one copy per pixel, kept apart in synthesis, because
  // a single register would drive some two thousand multiplier and shifter inputs.
  lane_corrs_t corr_r;
  (* dont_touch = "true" *) logic signed [7:0] zp_res_r[DRAIN_PX];
  (* dont_touch = "true" *) logic signed [31:0] res_mult_r[DRAIN_PX];
  (* dont_touch = "true" *) logic signed [31:0] lane_mult_r[DRAIN_PX][LANES];
  (* dont_touch = "true" *) logic [5:0] res_shift_r[DRAIN_PX][2];
  (* dont_touch = "true" *) lane_shifts_t shift_r[DRAIN_PX][2];
  (* dont_touch = "true" *) logic res_en_r[DRAIN_PX];
  logic fp_res_en_r;
  (* dont_touch = "true" *) logic signed [15:0] leaky_mult_r[DRAIN_PX];
  (* dont_touch = "true" *) logic [5:0] leaky_shift_r[DRAIN_PX][2];
  (* dont_touch = "true" *) act_e act_r[DRAIN_PX];
  (* dont_touch = "true" *) logic signed [15:0] relu6_max_r[DRAIN_PX];
  (* dont_touch = "true" *) logic signed [7:0] zp_out_r[DRAIN_PX];
  logic [LANES-1:0] keep_r;
  logic pack_fp16_r;
  pool_e pack_pool_r;
  logic [15:0] pack_pitch_r;
  logic [10:0] pack_cols_r;
  logic pack_stride2_r;
  logic [X_W-1:0] last_tile_x_r;
  logic pack_row_end_r;
  logic [10:0] last_tile_col;

  // Packing and the output queue
  logic pack_valid;
  logic pack8_valid;
  logic [WORDS-1:0] pack8_word_valid;
  spad_addr_t [WORDS-1:0] pack8_addr;
  spad_word_t [WORDS-1:0] pack8_data;
  logic pack8_last;
  logic pack8_ctx;
  logic pack16_valid;
  logic pack16_word_valid;
  spad_addr_t pack16_addr;
  spad_word_t pack16_data;
  logic pack16_last;
  logic pack16_ctx;
  logic pack16_busy;
  logic [WORDS-1:0] pack_word_valid;
  spad_addr_t [WORDS-1:0] pack_addr;
  spad_word_t [WORDS-1:0] pack_data;
  logic pack_last;
  logic pack_ctx;
  logic oq_room;
  logic oq_empty;
  logic job_end;
  logic job_end_ctx;

  // Per-stage context fields
  job_t stage_job[LAT+1];

  // Both lane kinds end at stage LAT
  if (LAT != 3 + 2 * FP_ADD_SPLIT_LAT + 2 * FP_MUL_LAT) begin : g_lat_check
    $error("FP16 lane stages do not add up to LAT");
  end

  always_comb begin
    for (int k = 0; k <= LAT; k++) begin
      stage_job[k] = ctx_job[pctx[k]];
    end
  end

  // Claim a context as soon as a job's first beat shows, then accept its beats
  assign in_claim = i_drain_valid & i_drain.first & ~claimed_r & setup_idle
      & ~ctx_busy[ctx_alloc_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_alloc_r <= 1'b0;
      claim_ctx_r <= 1'b0;
      claimed_r <= 1'b0;
      in_ctx_r <= 1'b0;
    end else if (i_clear) begin
      ctx_alloc_r <= 1'b0;
      claim_ctx_r <= 1'b0;
      claimed_r <= 1'b0;
      in_ctx_r <= 1'b0;
    end else begin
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

  // Contexts, their setup and parameters
  pnp_vpu_ctx u_ctx (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_claim(in_claim),
      .i_claim_ctx(ctx_alloc_r),
      .i_claim_job(i_drain.job),
      .i_wsum_valid(i_wsum_valid),
      .i_wsum_buf(i_wsum_buf),
      .i_wsum(i_wsum),
      .o_wsum_ready(o_wsum_ready),
      .o_pbr_valid(o_pbr_valid),
      .o_pbr_addr(o_pbr_addr),
      .i_pbr_rdata(i_pbr_rdata),
      .i_pbr_rvalid(i_pbr_rvalid),
      .i_job_end(job_end),
      .i_job_end_ctx(job_end_ctx),
      .o_job(ctx_job),
      .o_busy(ctx_busy),
      .o_ready(ctx_ready),
      .o_bias(ctx_bias),
      .o_mult(ctx_mult),
      .o_shift(ctx_shift),
      .o_corr(ctx_corr),
      .o_res_base(ctx_res_base),
      .o_out_base(ctx_out_base),
      .o_setup_idle(setup_idle)
  );

  always_comb begin
    for (int c = 0; c < CTXS; c++) begin
      ctx_res_pitch[c] = ctx_job[c].res_region.row_pitch;
    end
  end

  // Beat queue, residual reads and launch
  assign drained = (pv_r == '0) & ~pack8_valid & ~pack16_busy;

  pnp_vpu_bq u_bq (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_drain_valid(i_drain_valid),
      .i_drain(i_drain),
      .o_drain_ready(o_drain_ready),
      .o_accept(in_accept),
      .i_claimed(claimed_r),
      .i_claim_ctx(claim_ctx_r),
      .i_in_ctx(in_ctx_r),
      .i_res_base(ctx_res_base),
      .i_res_pitch(ctx_res_pitch),
      .o_spr_valid(o_spr_valid[WORDS-1:0]),
      .o_spr_addr(o_spr_addr[WORDS-1:0]),
      .i_spr_gnt(i_spr_gnt[WORDS-1:0]),
      .i_spr_rdata(i_spr_rdata[WORDS-1:0]),
      .i_spr_rvalid(i_spr_rvalid[WORDS-1:0]),
      .i_ctx_ready(ctx_ready),
      .i_room(oq_room),
      .i_drained(drained),
      .o_launch(launch),
      .o_launch_ctx(launch_ctx),
      .o_issue(issue),
      .o_beat(beat),
      .o_res(beat_res),
      .o_empty(bq_empty)
  );

  assign o_spr_valid[VPU_RD_PORTS-1:WORDS] = '0;
  assign o_spr_addr[VPU_RD_PORTS-1:WORDS]  = '0;

  always_comb begin
    for (int p = 0; p < DRAIN_PX; p++) begin
      for (int l = 0; l < LANES; l++) begin
        lane_res[p][l] = beat_res[p/2][64*(p%2)+8*l+:8];
      end
    end
    for (int l = 0; l < LANES; l++) begin
      lane_res16[l] = beat_res[0][16*l+:16];
    end
  end

  // Pipeline flags and coordinates beside the lanes
  assign pctx = {pctx_r, beat.ctx};
  assign launch_row = stage_job[0].post.pool != POOL_NONE ? beat.y >> 1 : beat.y;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pv_r <= '0;
    end else if (i_clear) begin
      pv_r <= '0;
    end else begin
      pv_r <= {pv_r[LAT-1:1], issue};
    end
  end

  always_ff @(posedge i_clk) begin
    pctx_r <= {pctx_r[LAT-1:1], beat.ctx};
    pquad_r <= {pquad_r[LAT-1:1], beat.quad};
    plast_r <= {plast_r[LAT-1:1], beat.last};
    px_r[1] <= beat.x;
    py_r[1] <= beat.y;
    prow_r[1] <= spad_addr_t'(launch_row * stage_job[0].out_region.row_pitch);
    for (int k = 2; k <= LAT; k++) begin
      px_r[k]   <= px_r[k-1];
      py_r[k]   <= py_r[k-1];
      prow_r[k] <= prow_r[k-1];
    end
    prow_r[2] <= ctx_out_base[pctx[1]] + prow_r[1];
  end

  // Select each context field a cycle before the stage that reads it, so that
  // the context select and its fan-out stay off the lane arithmetic
  always_ff @(posedge i_clk) begin
    corr_r <= ctx_corr[launch_ctx];
    for (int p = 0; p < DRAIN_PX; p++) begin
      for (int l = 0; l < LANES; l++) begin
        lane_mult_r[p][l] <= ctx_mult[pctx[1]][l];
      end
    end
    fp_res_en_r <= stage_job[FP_ADD_SPLIT_LAT+FP_MUL_LAT].post.res_en;
    keep_r <= stage_job[15].out_mask;
    pack_fp16_r <= stage_job[LAT-1].fp16;
    pack_pool_r <= stage_job[LAT-1].post.pool;
    pack_pitch_r <= stage_job[LAT-1].out_region.row_pitch;
    pack_cols_r <= stage_job[LAT-1].tile_cols;
  end

  // Find the first pixel of the last tile of a stride-2 row, 3 * (tile_cols - 1),
  // a stage ahead, and compare it with the beat's pixel a stage later
  assign last_tile_col = stage_job[LAT-2].tile_cols - 11'd1;

  always_ff @(posedge i_clk) begin
    pack_stride2_r <= stage_job[LAT-1].mode == MODE_WINO2 && stage_job[LAT-1].stride2;
    last_tile_x_r  <= X_W'(last_tile_col) + (X_W'(last_tile_col) << 1);
    pack_row_end_r <= px_r[LAT-1] == last_tile_x_r;
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < DRAIN_PX; p++) begin
      zp_res_r[p] <= ctx_job[launch_ctx].post.zp_res;
      res_mult_r[p] <= stage_job[0].post.res_mult;
      res_shift_r[p][0] <= stage_job[3].post.res_shift;
      res_shift_r[p][1] <= res_shift_r[p][0];
      shift_r[p][0] <= ctx_shift[pctx[6]];
      shift_r[p][1] <= shift_r[p][0];
      res_en_r[p] <= stage_job[7].post.res_en;
      leaky_mult_r[p] <= stage_job[10].post.leaky_mult;
      leaky_shift_r[p][0] <= stage_job[13].post.leaky_shift;
      leaky_shift_r[p][1] <= leaky_shift_r[p][0];
      act_r[p] <= stage_job[14].post.act;
      relu6_max_r[p] <= stage_job[14].post.relu6_max;
      zp_out_r[p] <= stage_job[15].post.zp_out;
    end
  end

  // Arithmetic lanes
  for (genvar p = 0; p < DRAIN_PX; p++) begin : g_pixel
    for (genvar l = 0; l < LANES; l++) begin : g_lane
      pnp_vpu_lane u_lane (
          .i_clk(i_clk),
          .i_acc(beat.data[p][l]),
          .i_res(lane_res[p][l]),
          .i_corr(corr_r[l]),
          .i_zp_res(zp_res_r[p]),
          .i_res_mult(res_mult_r[p]),
          .i_mult(lane_mult_r[p][l]),
          .i_res_shift_first(res_shift_r[p][0]),
          .i_res_shift_last(res_shift_r[p][1]),
          .i_shift_amount(shift_r[p][0][l].amount),
          .i_shift_round(shift_r[p][1][l].round),
          .i_res_en(res_en_r[p]),
          .i_leaky_mult(leaky_mult_r[p]),
          .i_leaky_shift_first(leaky_shift_r[p][0]),
          .i_leaky_shift_last(leaky_shift_r[p][1]),
          .i_act(act_r[p]),
          .i_relu6_max(relu6_max_r[p]),
          .i_zp_out(zp_out_r[p]),
          .i_keep(keep_r[l]),
          .o_q(lane_q[p][l])
      );
    end
  end

  // FP16 lanes: the pixel of data[0], FP32 bits in [31:0]
  for (genvar l = 0; l < LANES; l++) begin : g_fp_lane
    pnp_vpu_fp_lane u_fp_lane (
        .i_clk(i_clk),
        .i_y(beat.data[0][l][31:0]),
        .i_bias(ctx_bias[pctx[0]][l]),
        .i_res(lane_res16[l]),
        .i_res_scale(stage_job[0].post.fp_res_scale),
        .i_scale(ctx_mult[pctx[FP_ADD_SPLIT_LAT]][l]),
        .i_res_en(fp_res_en_r),
        .i_leaky(stage_job[2*FP_ADD_SPLIT_LAT+FP_MUL_LAT].post.fp_leaky),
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
      .i_valid(pv_r[LAT] & ~pack_fp16_r),
      .i_q(lane_q),
      .i_pair(px_r[LAT][X_W-1:1]),
      .i_row_odd(py_r[LAT][0]),
      .i_quad(pquad_r[LAT]),
      .i_last(plast_r[LAT]),
      .i_ctx(pctx_r[LAT]),
      .i_row_addr(prow_r[LAT]),
      .i_pool(pack_pool_r),
      .i_row_pitch(pack_pitch_r),
      .i_tile_cols(pack_cols_r),
      .i_stride2(pack_stride2_r),
      .i_odd(px_r[LAT][0]),
      .i_row_end(pack_row_end_r),
      .o_valid(pack8_valid),
      .o_word_valid(pack8_word_valid),
      .o_addr(pack8_addr),
      .o_data(pack8_data),
      .o_last(pack8_last),
      .o_ctx(pack8_ctx)
  );

  pnp_vpu_pool u_pool (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_valid(pv_r[LAT] & pack_fp16_r),
      .i_q(lane_q16),
      .i_x(px_r[LAT]),
      .i_row_odd(py_r[LAT][0]),
      .i_last(plast_r[LAT]),
      .i_ctx(pctx_r[LAT]),
      .i_row_addr(prow_r[LAT]),
      .i_pool(pack_pool_r),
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
    pack_word_valid = pack8_word_valid;
    pack_addr = pack8_addr;
    pack_data = pack8_data;
    pack_last = pack8_last;
    pack_ctx = pack8_ctx;
    if (pack16_valid) begin
      pack_word_valid = {1'b0, pack16_word_valid};
      pack_addr = {spad_addr_t'(0), pack16_addr};
      pack_data = {spad_word_t'(0), pack16_data};
      pack_last = pack16_last;
      pack_ctx = pack16_ctx;
    end
  end

  // Output queue and the write lanes
  pnp_vpu_oq u_oq (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_push(pack_valid),
      .i_word_valid(pack_word_valid),
      .i_addr(pack_addr),
      .i_data(pack_data),
      .i_last(pack_last),
      .i_ctx(pack_ctx),
      .o_spw_valid(o_spw_valid[WORDS-1:0]),
      .o_spw_addr(o_spw_addr[WORDS-1:0]),
      .o_spw_data(o_spw_data[WORDS-1:0]),
      .i_spw_gnt(i_spw_gnt[WORDS-1:0]),
      .i_launch(launch),
      .o_room(oq_room),
      .i_job(ctx_job),
      .o_job_end(job_end),
      .o_job_end_ctx(job_end_ctx),
      .o_job_done_valid(o_job_done_valid),
      .o_job_done(o_job_done),
      .o_empty(oq_empty)
  );

  assign o_spw_valid[VPU_WR_PORTS-1:WORDS] = '0;
  assign o_spw_addr[VPU_WR_PORTS-1:WORDS] = '0;
  assign o_spw_data[VPU_WR_PORTS-1:WORDS] = '0;

  assign o_idle = bq_empty & (pv_r == '0) & oq_empty & setup_idle & ~claimed_r & (ctx_busy == '0)
      & ~pack8_valid & ~pack16_busy;

`ifndef SYNTHESIS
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
  end

  // One job at a time per accumulator buffer
  property p_one_job_per_buffer;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    in_claim && ctx_busy[~ctx_alloc_r] |-> ctx_job[~ctx_alloc_r].buffer != i_drain.job.buffer;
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

  // A job starts with its first beat
  property p_first_opens_job;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    in_accept |-> i_drain.first ? claimed_r : ctx_busy[in_ctx_r] && !claimed_r;
  endproperty
  a_first_opens_job :
  assert property (p_first_opens_job);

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

  // Stride-2 F(2x2) never pools, and its INT8 beats are rows of three pixels
  property p_stride2_no_pool;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    in_claim && i_drain.job.mode == MODE_WINO2 && i_drain.job.stride2 |->
      i_drain.job.post.pool == POOL_NONE;
  endproperty
  a_stride2_no_pool :
  assert property (p_stride2_no_pool);

  property p_stride2_rows;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    in_accept && i_drain.job.mode == MODE_WINO2 && i_drain.job.stride2 && !i_drain.job.fp16 |->
      !i_drain.quad && i_drain.data[DRAIN_PX-1] == '0;
  endproperty
  a_stride2_rows :
  assert property (p_stride2_rows);

  property p_clear_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_clear |-> o_idle && !i_drain_valid;
  endproperty
  a_clear_when_idle :
  assert property (p_clear_when_idle);
`endif

endmodule
