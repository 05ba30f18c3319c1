// Post-processing against its mutant

module pnp_vpu_equiv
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

  // Every output of the unit
  typedef struct packed {
    logic drain_ready;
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
  } outputs_t;

  outputs_t design_out;
  outputs_t mutant_out;
  // The proof starts from this value, which only a formal harness may rely on
  // verilator lint_off PROCASSINIT
  logic started_r = 1'b0;
  // verilator lint_on PROCASSINIT

  pnp_vpu u_design (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_drain_valid(i_drain_valid),
      .i_drain(i_drain),
      .o_drain_ready(design_out.drain_ready),
      .i_wsum_valid(i_wsum_valid),
      .i_wsum_buf(i_wsum_buf),
      .i_wsum(i_wsum),
      .o_wsum_ready(design_out.wsum_ready),
      .o_pbr_valid(design_out.pbr_valid),
      .o_pbr_addr(design_out.pbr_addr),
      .i_pbr_rdata(i_pbr_rdata),
      .i_pbr_rvalid(i_pbr_rvalid),
      .o_spw_valid(design_out.spw_valid),
      .o_spw_addr(design_out.spw_addr),
      .o_spw_data(design_out.spw_data),
      .i_spw_gnt(i_spw_gnt),
      .o_spr_valid(design_out.spr_valid),
      .o_spr_addr(design_out.spr_addr),
      .i_spr_gnt(i_spr_gnt),
      .i_spr_rdata(i_spr_rdata),
      .i_spr_rvalid(i_spr_rvalid),
      .o_job_done_valid(design_out.job_done_valid),
      .o_job_done(design_out.job_done),
      .i_clear(i_clear),
      .o_idle(design_out.idle)
  );

  pnp_vpu_mutant u_mutant (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_drain_valid(i_drain_valid),
      .i_drain(i_drain),
      .o_drain_ready(mutant_out.drain_ready),
      .i_wsum_valid(i_wsum_valid),
      .i_wsum_buf(i_wsum_buf),
      .i_wsum(i_wsum),
      .o_wsum_ready(mutant_out.wsum_ready),
      .o_pbr_valid(mutant_out.pbr_valid),
      .o_pbr_addr(mutant_out.pbr_addr),
      .i_pbr_rdata(i_pbr_rdata),
      .i_pbr_rvalid(i_pbr_rvalid),
      .o_spw_valid(mutant_out.spw_valid),
      .o_spw_addr(mutant_out.spw_addr),
      .o_spw_data(mutant_out.spw_data),
      .i_spw_gnt(i_spw_gnt),
      .o_spr_valid(mutant_out.spr_valid),
      .o_spr_addr(mutant_out.spr_addr),
      .i_spr_gnt(i_spr_gnt),
      .i_spr_rdata(i_spr_rdata),
      .i_spr_rvalid(i_spr_rvalid),
      .o_job_done_valid(mutant_out.job_done_valid),
      .o_job_done(mutant_out.job_done),
      .i_clear(i_clear),
      .o_idle(mutant_out.idle)
  );

  // Hold reset in the first cycle. The proof script gives both copies the same power-up state.
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // Compare every output in every cycle
  always_comb begin
    assert (design_out == mutant_out);
  end

endmodule
