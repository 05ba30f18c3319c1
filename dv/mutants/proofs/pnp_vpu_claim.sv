// Claim context of the post-processing

module pnp_vpu_claim
  import pnp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_drain_valid,
    input drain_t i_drain,
    input logic i_wsum_valid,
    input logic i_wsum_buf,
    input wsums_t i_wsum,
    input pbuf_word_t i_pbr_rdata,
    input logic i_pbr_rvalid,
    input logic [VPU_WR_PORTS-1:0] i_spw_gnt,
    input logic [VPU_RD_PORTS-1:0] i_spr_gnt,
    input spad_word_t [VPU_RD_PORTS-1:0] i_spr_rdata,
    input logic [VPU_RD_PORTS-1:0] i_spr_rvalid,
    input logic i_clear
);

  // Outputs that the proof does not read
  // verilator lint_off UNUSEDSIGNAL
  logic wsum_ready;
  logic pbr_valid;
  pbuf_addr_t pbr_addr;
  logic [VPU_WR_PORTS-1:0] spw_valid;
  spad_addr_t [VPU_WR_PORTS-1:0] spw_addr;
  spad_word_t [VPU_WR_PORTS-1:0] spw_data;
  logic [VPU_RD_PORTS-1:0] spr_valid;
  spad_addr_t [VPU_RD_PORTS-1:0] spr_addr;
  logic job_done_valid;
  job_t job_done;
  logic idle;
  // verilator lint_on UNUSEDSIGNAL

  logic drain_ready;
  logic written_r;
  // The proof starts from this value, which only a formal harness may rely on
  // verilator lint_off PROCASSINIT
  logic started_r = 1'b0;
  // verilator lint_on PROCASSINIT

  pnp_vpu u_vpu (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_drain_valid(i_drain_valid),
      .i_drain(i_drain),
      .o_drain_ready(drain_ready),
      .i_wsum_valid(i_wsum_valid),
      .i_wsum_buf(i_wsum_buf),
      .i_wsum(i_wsum),
      .o_wsum_ready(wsum_ready),
      .o_pbr_valid(pbr_valid),
      .o_pbr_addr(pbr_addr),
      .i_pbr_rdata(i_pbr_rdata),
      .i_pbr_rvalid(i_pbr_rvalid),
      .o_spw_valid(spw_valid),
      .o_spw_addr(spw_addr),
      .o_spw_data(spw_data),
      .i_spw_gnt(i_spw_gnt),
      .o_spr_valid(spr_valid),
      .o_spr_addr(spr_addr),
      .i_spr_gnt(i_spr_gnt),
      .i_spr_rdata(i_spr_rdata),
      .i_spr_rvalid(i_spr_rvalid),
      .o_job_done_valid(job_done_valid),
      .o_job_done(job_done),
      .i_clear(i_clear),
      .o_idle(idle)
  );

  // Start in reset
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // Track whether a claim has loaded the claim context since the last reset or clear
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      written_r <= 1'b0;
    end else if (u_vpu.in_claim) begin
      written_r <= 1'b1;
    end
  end

  // A first beat is taken only while a claim is held, and a claim is held only after a load
  always_comb begin
    if (started_r) begin
      assert (!(i_drain_valid && drain_ready && i_drain.first) || u_vpu.claimed_r);
      assert (!u_vpu.claimed_r || written_r);
    end
  end

endmodule
