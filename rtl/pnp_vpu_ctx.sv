// Post-processing job contexts

module pnp_vpu_ctx
  import pnp_pkg::*;
  import pnp_vpu_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_claim,
    input logic i_claim_ctx,
    input job_t i_claim_job,
    input logic i_wsum_valid,
    input logic i_wsum_buf,
    input wsums_t i_wsum,
    output logic o_wsum_ready,
    output logic o_pbr_valid,
    output pbuf_addr_t o_pbr_addr,
    input pbuf_word_t i_pbr_rdata,
    input logic i_pbr_rvalid,
    input logic i_job_end,
    input logic i_job_end_ctx,
    output job_t [CTXS-1:0] o_job,
    output logic [CTXS-1:0] o_busy,
    output logic [CTXS-1:0] o_ready,
    output lane_words_t [CTXS-1:0] o_bias,
    output lane_words_t [CTXS-1:0] o_mult,
    output lane_shifts_t [CTXS-1:0] o_shift,
    output lane_corrs_t [CTXS-1:0] o_corr,
    output spad_addr_t [CTXS-1:0] o_res_base,
    output spad_addr_t [CTXS-1:0] o_out_base,
    output logic o_setup_idle
);

  localparam int unsigned PAR_WORDS = 4;

  typedef enum logic [1:0] {
    SETUP_IDLE,
    SETUP_READ,
    SETUP_WAIT
  } setup_e;

  // Contexts
  job_t [CTXS-1:0] job_r;
  logic [CTXS-1:0] busy_r;
  logic [CTXS-1:0] ready_r;
  lane_words_t [CTXS-1:0] bias_r;
  lane_words_t [CTXS-1:0] mult_r;
  lane_shifts_t [CTXS-1:0] shift_r;
  lane_corrs_t [CTXS-1:0] corr_r;
  spad_addr_t [CTXS-1:0] res_base_r;
  spad_addr_t [CTXS-1:0] out_base_r;

  // Setup: parameter reads, weight sums, correction terms
  setup_e setup_r;
  logic setup_ctx_r;
  logic [$clog2(PAR_WORDS)-1:0] par_rd_r;
  logic [$clog2(PAR_WORDS):0] par_got_r;
  logic signed [CORR_W-1:0] setup_bias_r[LANES];
  logic setup_sparse_r;
  logic signed [20:0] zp_low_r[LANES];
  logic signed [20:0] zp_high_r[LANES];
  logic signed [CORR_W-1:0] zp_term_r[LANES];
  logic signed [7:0] zp_op_r;
  wsums_t wsum_op_r;
  logic zp_half_r;
  logic zp_ready_r;
  wsums_t wsum_r[2];
  logic [1:0] wsum_full_r;
  logic setup_buf;
  logic take_wsum;
  logic wsum_taken_r;
  logic setup_done;

  // Split a record's shift s into s - 1 and a rounding step, none for s = 0.
  // A sparse job shifts by s + 2. Its first step of 64 for s = 63 is cut to 63,
  // which gives the same result because the 64-bit product reaches the lane
  // sign-extended to 65 bits.
  function automatic req_shift_t lane_shift(input logic [5:0] s, input logic sparse);
    req_shift_t result;
    if (sparse) begin
      result.round  = 1'b1;
      result.amount = (s == 6'd63) ? 6'd63 : s + 6'd1;
    end else begin
      result.round  = s != '0;
      result.amount = (s == '0) ? 6'd0 : s - 6'd1;
    end
    return result;
  endfunction

  // Record the job fields and region bases of the claimed context
  always_ff @(posedge i_clk) begin
    if (i_claim) begin
      job_r[i_claim_ctx] <= i_claim_job;
      res_base_r[i_claim_ctx] <= i_claim_job.res_region.base
          + spad_addr_t'(i_claim_job.res_plane * i_claim_job.res_region.plane_pitch);
      out_base_r[i_claim_ctx] <= i_claim_job.out_region.base
          + spad_addr_t'(i_claim_job.out_plane * i_claim_job.out_region.plane_pitch);
    end
  end

  // Take the weight sums of each accumulator buffer
  assign o_wsum_ready = ~wsum_full_r[i_wsum_buf];
  assign setup_buf = job_r[setup_ctx_r].buffer;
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
      setup_sparse_r <= 1'b0;
      par_rd_r <= '0;
      par_got_r <= '0;
      wsum_taken_r <= 1'b0;
      zp_half_r <= 1'b0;
      zp_ready_r <= 1'b0;
    end else if (i_clear) begin
      setup_r <= SETUP_IDLE;
      setup_ctx_r <= 1'b0;
      setup_sparse_r <= 1'b0;
      par_rd_r <= '0;
      par_got_r <= '0;
      wsum_taken_r <= 1'b0;
      zp_half_r <= 1'b0;
      zp_ready_r <= 1'b0;
    end else begin
      if (i_pbr_rvalid) begin
        par_got_r <= par_got_r + 1'b1;
      end
      if (take_wsum) begin
        wsum_taken_r <= 1'b1;
      end
      zp_half_r  <= wsum_taken_r;
      zp_ready_r <= zp_half_r;
      case (setup_r)
        SETUP_IDLE: begin
          if (i_claim) begin
            setup_r <= SETUP_READ;
            setup_ctx_r <= i_claim_ctx;
            setup_sparse_r <= i_claim_job.sparse & ~i_claim_job.fp16;
            par_rd_r <= '0;
            par_got_r <= '0;
            wsum_taken_r <= 1'b0;
            zp_half_r <= 1'b0;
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
  assign o_pbr_addr  = {job_r[setup_ctx_r].par_half, job_r[setup_ctx_r].par_word + 7'(par_rd_r)};

  // Bias, multiplier and shift of records 2w and 2w + 1, then bias - ZP_IN * wsum.
  // A sparse job takes four times both terms.
  always_ff @(posedge i_clk) begin
    if (i_pbr_rvalid) begin
      for (int h = 0; h < 2; h++) begin
        bias_r[setup_ctx_r][2*par_got_r[1:0]+h] <= i_pbr_rdata[128*h+:32];
        mult_r[setup_ctx_r][2*par_got_r[1:0]+h] <= i_pbr_rdata[128*h+32+:32];
        shift_r[setup_ctx_r][2*par_got_r[1:0]+h] <= lane_shift(
            i_pbr_rdata[128*h+64+:6], setup_sparse_r
        );
        setup_bias_r[2*par_got_r[1:0]+h] <= CORR_W'($signed(
            i_pbr_rdata[128*h+:32]
        )) <<< (setup_sparse_r ? 2 : 0);
      end
    end
    // Register the operands first, because the context and buffer selects
    // ahead of the product miss the clock in the whole design
    if (take_wsum) begin
      zp_op_r   <= job_r[setup_ctx_r].post.zp_in;
      wsum_op_r <= wsum_r[setup_buf];
    end
    // Form each product from two halves of the weight sum over two cycles,
    // which the parameter reads hide
    for (int o = 0; o < LANES; o++) begin
      zp_low_r[o] <= 21'(zp_op_r) * $signed({1'b0, wsum_op_r[o][12:0]});
      zp_high_r[o] <= 21'(zp_op_r) * 21'($signed(wsum_op_r[o][WSUM_W-1:13]));
      zp_term_r[o] <= (CORR_W'(zp_high_r[o]) <<< (setup_sparse_r ? 15 : 13)) +
          (CORR_W'(zp_low_r[o]) <<< (setup_sparse_r ? 2 : 0));
    end
    // Subtract from the bias copy of this setup, so that no context select
    // comes ahead of the subtraction
    if (setup_done) begin
      for (int o = 0; o < LANES; o++) begin
        corr_r[setup_ctx_r][o] <= setup_bias_r[o] - zp_term_r[o];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= '0;
      ready_r <= '0;
    end else if (i_clear) begin
      busy_r  <= '0;
      ready_r <= '0;
    end else begin
      for (int c = 0; c < CTXS; c++) begin
        if (i_claim && i_claim_ctx == 1'(c)) begin
          busy_r[c] <= 1'b1;
        end else if (i_job_end && i_job_end_ctx == 1'(c)) begin
          busy_r[c] <= 1'b0;
        end
        if (setup_done && setup_ctx_r == 1'(c)) begin
          ready_r[c] <= 1'b1;
        end else if (i_job_end && i_job_end_ctx == 1'(c)) begin
          ready_r[c] <= 1'b0;
        end
      end
    end
  end

  assign o_job = job_r;
  assign o_busy = busy_r;
  assign o_ready = ready_r;
  assign o_bias = bias_r;
  assign o_mult = mult_r;
  assign o_shift = shift_r;
  assign o_corr = corr_r;
  assign o_res_base = res_base_r;
  assign o_out_base = out_base_r;
  assign o_setup_idle = setup_r == SETUP_IDLE;

`ifndef SYNTHESIS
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

  // Parameter words come only when read

  property p_param_return;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_pbr_rvalid |-> (setup_r == SETUP_READ || setup_r == SETUP_WAIT) && par_got_r < ($clog2(
        PAR_WORDS
    ) + 1)'(PAR_WORDS);
  endproperty
  a_param_return :
  assert property (p_param_return);

`endif

endmodule
