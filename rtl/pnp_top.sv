// Polder-NPU top level

module pnp_top
  import pnp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_apb_psel,
    input logic i_apb_penable,
    input logic i_apb_pwrite,
    input logic [APB_AW-1:0] i_apb_paddr,
    input logic [APB_DW-1:0] i_apb_pwdata,
    input logic [APB_DW/8-1:0] i_apb_pstrb,
    input logic [2:0] i_apb_pprot,
    output logic [APB_DW-1:0] o_apb_prdata,
    output logic o_apb_pready,
    output logic o_apb_pslverr,
    output logic [AXI_IDW-1:0] o_axi_awid,
    output addr_t o_axi_awaddr,
    output logic [7:0] o_axi_awlen,
    output logic [2:0] o_axi_awsize,
    output logic [1:0] o_axi_awburst,
    output logic o_axi_awlock,
    output logic [3:0] o_axi_awcache,
    output logic [2:0] o_axi_awprot,
    output logic o_axi_awvalid,
    input logic i_axi_awready,
    output logic [AXI_DW-1:0] o_axi_wdata,
    output logic [AXI_SW-1:0] o_axi_wstrb,
    output logic o_axi_wlast,
    output logic o_axi_wvalid,
    input logic i_axi_wready,
    input logic [AXI_IDW-1:0] i_axi_bid,
    input logic [1:0] i_axi_bresp,
    input logic i_axi_bvalid,
    output logic o_axi_bready,
    output logic [AXI_IDW-1:0] o_axi_arid,
    output addr_t o_axi_araddr,
    output logic [7:0] o_axi_arlen,
    output logic [2:0] o_axi_arsize,
    output logic [1:0] o_axi_arburst,
    output logic o_axi_arlock,
    output logic [3:0] o_axi_arcache,
    output logic [2:0] o_axi_arprot,
    output logic o_axi_arvalid,
    input logic i_axi_arready,
    input logic [AXI_IDW-1:0] i_axi_rid,
    input logic [AXI_DW-1:0] i_axi_rdata,
    input logic [1:0] i_axi_rresp,
    input logic i_axi_rlast,
    input logic i_axi_rvalid,
    output logic o_axi_rready,
    output logic o_irq_done,
    output logic o_irq_error
);

  // Unit interconnect
  logic cmd_fetch_valid;
  addr_t cmd_fetch_addr;
  idx_t cmd_fetch_idx;
  logic cmd_desc_valid;
  desc_t cmd_desc;
  idx_t cmd_desc_idx;
  logic cmd_abort;
  logic cmd_drop_valid;
  idx_t cmd_drop_idx;
  idx_t cmd_cons_idx;
  idx_t cmd_ring_mask;
  logic cmd_clear;
  logic seq_desc_ready;
  logic seq_desc_done_valid;
  idx_t seq_desc_done_idx;
  logic seq_inval_valid;
  idx_t seq_inval_idx;
  inval_e seq_inval_code;
  logic seq_idle;
  logic seq_load_valid;
  dma_task_t seq_load;
  logic seq_store_valid;
  dma_task_t seq_store;
  logic seq_kreq_valid;
  kreq_t seq_kreq;
  logic seq_step_valid;
  step_t seq_step;
  logic seq_job_valid;
  job_t seq_job;
  logic seq_stall_load;
  logic seq_stall_store;
  logic dma_fetch_ready;
  logic dma_fetch_beat_valid;
  logic [AXI_DW-1:0] dma_fetch_beat_data;
  logic dma_fetch_beat_last;
  logic dma_load_ready;
  logic dma_load_done_valid;
  slot_e dma_load_done_slot;
  logic dma_store_ready;
  logic dma_store_read_done_valid;
  slot_e dma_store_read_done_slot;
  logic dma_store_done_valid;
  idx_t dma_store_done_idx;
  logic dma_store_done_last;
  logic dma_err_valid;
  err_code_e dma_err_code;
  idx_t dma_err_idx;
  addr_t dma_err_addr;
  logic dma_idle;
  logic [DMA_WR_PORTS-1:0] dma_spw_valid;
  spad_addr_t [DMA_WR_PORTS-1:0] dma_spw_addr;
  spad_word_t [DMA_WR_PORTS-1:0] dma_spw_data;
  logic [DMA_RD_PORTS-1:0] dma_spr_valid;
  spad_addr_t [DMA_RD_PORTS-1:0] dma_spr_addr;
  logic dma_wbw_valid;
  wbuf_addr_t dma_wbw_addr;
  wbuf_word_t dma_wbw_data;
  logic dma_pbw_valid;
  pbuf_addr_t dma_pbw_addr;
  pbuf_word_t dma_pbw_data;
  logic dma_stall_ar;
  logic dma_stall_w;
  logic [ITX_PORTS-1:0] spad_itx_gnt;
  spad_word_t [ITX_PORTS-1:0] spad_itx_rdata;
  logic [ITX_PORTS-1:0] spad_itx_rvalid;
  logic [VPU_WR_PORTS-1:0] spad_vpw_gnt;
  logic [VPU_RD_PORTS-1:0] spad_vpr_gnt;
  spad_word_t [VPU_RD_PORTS-1:0] spad_vpr_rdata;
  logic [VPU_RD_PORTS-1:0] spad_vpr_rvalid;
  logic [DMA_WR_PORTS-1:0] spad_dmw_gnt;
  logic [DMA_RD_PORTS-1:0] spad_dmr_gnt;
  spad_word_t [DMA_RD_PORTS-1:0] spad_dmr_rdata;
  logic [DMA_RD_PORTS-1:0] spad_dmr_rvalid;
  wbuf_word_t [1:0] spad_wbr_rdata;
  logic spad_wbr_rvalid;
  pbuf_word_t spad_pbr_rdata;
  logic spad_pbr_rvalid;
  logic itx_step_ready;
  logic [ITX_PORTS-1:0] itx_sp_valid;
  spad_addr_t [ITX_PORTS-1:0] itx_sp_addr;
  logic itx_v_valid;
  step_t itx_v_step;
  vin_t itx_v_data;
  vpair_t itx_v_pair;
  logic itx_retire_valid;
  logic itx_retire_task_last;
  logic itx_idle;
  logic ktx_kreq_ready;
  logic ktx_kset_full;
  logic ktx_wbr_valid;
  wbuf_addr_t ktx_wbr_addr;
  logic ktx_wset_valid;
  logic [3:0] ktx_wset_group;
  logic ktx_wset_all;
  wset_t ktx_wset_data;
  wsel_t ktx_wset_sel;
  logic ktx_wsum_valid;
  logic ktx_wsum_buf;
  wsums_t ktx_wsum;
  logic ktx_idle;
  logic mac_swapped;
  logic mac_p_valid;
  step_t mac_p_step;
  psums_t mac_p_data;
  logic mac_busy;
  logic mac_idle;
  logic acc_job_ready;
  logic acc_drain_valid;
  drain_t acc_drain;
  logic acc_drained_valid;
  logic acc_drained_buf;
  logic acc_idle;
  logic vpu_drain_ready;
  logic vpu_wsum_ready;
  logic vpu_pbr_valid;
  pbuf_addr_t vpu_pbr_addr;
  logic [VPU_WR_PORTS-1:0] vpu_spw_valid;
  spad_addr_t [VPU_WR_PORTS-1:0] vpu_spw_addr;
  spad_word_t [VPU_WR_PORTS-1:0] vpu_spw_data;
  logic [VPU_RD_PORTS-1:0] vpu_spr_valid;
  spad_addr_t [VPU_RD_PORTS-1:0] vpu_spr_addr;
  logic vpu_job_done_valid;
  job_t vpu_job_done;
  logic vpu_idle;

  logic cmd_apb_pready;
  logic dma_axi_awvalid;
  logic dma_axi_wvalid;
  logic dma_axi_bready;
  logic dma_axi_arvalid;
  logic dma_axi_rready;
  logic dp_idle;

  // Hold the port handshakes low while the reset input is low. The gates sit
  // here, on the reset port itself, and not behind a unit's reset tree.
  assign o_apb_pready = cmd_apb_pready && i_rst_n;
  assign o_axi_awvalid = dma_axi_awvalid && i_rst_n;
  assign o_axi_wvalid = dma_axi_wvalid && i_rst_n;
  assign o_axi_bready = dma_axi_bready && i_rst_n;
  assign o_axi_arvalid = dma_axi_arvalid && i_rst_n;
  assign o_axi_rready = dma_axi_rready && i_rst_n;

  assign dp_idle = itx_idle & ktx_idle & mac_idle & acc_idle & vpu_idle;

  pnp_cmd u_cmd (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_apb_psel(i_apb_psel),
      .i_apb_penable(i_apb_penable),
      .i_apb_pwrite(i_apb_pwrite),
      .i_apb_paddr(i_apb_paddr),
      .i_apb_pwdata(i_apb_pwdata),
      .i_apb_pstrb(i_apb_pstrb),
      .i_apb_pprot(i_apb_pprot),
      .o_apb_prdata(o_apb_prdata),
      .o_apb_pready(cmd_apb_pready),
      .o_apb_pslverr(o_apb_pslverr),
      .o_fetch_valid(cmd_fetch_valid),
      .o_fetch_addr(cmd_fetch_addr),
      .o_fetch_idx(cmd_fetch_idx),
      .i_fetch_ready(dma_fetch_ready),
      .i_fetch_beat_valid(dma_fetch_beat_valid),
      .i_fetch_beat_data(dma_fetch_beat_data),
      .i_fetch_beat_last(dma_fetch_beat_last),
      .o_desc_valid(cmd_desc_valid),
      .o_desc(cmd_desc),
      .o_desc_idx(cmd_desc_idx),
      .i_desc_ready(seq_desc_ready),
      .i_desc_done_valid(seq_desc_done_valid),
      .i_desc_done_idx(seq_desc_done_idx),
      .i_inval_valid(seq_inval_valid),
      .i_inval_idx(seq_inval_idx),
      .i_inval_code(seq_inval_code),
      .i_dma_err_valid(dma_err_valid),
      .i_dma_err_code(dma_err_code),
      .i_dma_err_idx(dma_err_idx),
      .i_dma_err_addr(dma_err_addr),
      .o_abort(cmd_abort),
      .o_drop_valid(cmd_drop_valid),
      .o_drop_idx(cmd_drop_idx),
      .o_cons_idx(cmd_cons_idx),
      .o_ring_mask(cmd_ring_mask),
      .o_clear(cmd_clear),
      .i_seq_idle(seq_idle),
      .i_dma_idle(dma_idle),
      .i_dp_idle(dp_idle),
      .i_mac_busy(mac_busy),
      .i_stall_load(seq_stall_load),
      .i_stall_store(seq_stall_store),
      .i_stall_ar(dma_stall_ar),
      .i_stall_w(dma_stall_w),
      .o_irq_done(o_irq_done),
      .o_irq_error(o_irq_error)
  );

  pnp_seq u_seq (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_desc_valid(cmd_desc_valid),
      .i_desc(cmd_desc),
      .i_desc_idx(cmd_desc_idx),
      .o_desc_ready(seq_desc_ready),
      .o_desc_done_valid(seq_desc_done_valid),
      .o_desc_done_idx(seq_desc_done_idx),
      .o_inval_valid(seq_inval_valid),
      .o_inval_idx(seq_inval_idx),
      .o_inval_code(seq_inval_code),
      .i_abort(cmd_abort),
      .i_drop_valid(cmd_drop_valid),
      .i_drop_idx(cmd_drop_idx),
      .i_cons_idx(cmd_cons_idx),
      .i_ring_mask(cmd_ring_mask),
      .i_clear(cmd_clear),
      .o_idle(seq_idle),
      .o_load_valid(seq_load_valid),
      .o_load(seq_load),
      .i_load_ready(dma_load_ready),
      .i_load_done_valid(dma_load_done_valid),
      .i_load_done_slot(dma_load_done_slot),
      .o_store_valid(seq_store_valid),
      .o_store(seq_store),
      .i_store_ready(dma_store_ready),
      .i_store_read_done_valid(dma_store_read_done_valid),
      .i_store_read_done_slot(dma_store_read_done_slot),
      .i_store_done_valid(dma_store_done_valid),
      .i_store_done_idx(dma_store_done_idx),
      .i_store_done_last(dma_store_done_last),
      .o_kreq_valid(seq_kreq_valid),
      .o_kreq(seq_kreq),
      .i_kreq_ready(ktx_kreq_ready),
      .i_kset_full(ktx_kset_full),
      .o_step_valid(seq_step_valid),
      .o_step(seq_step),
      .i_step_ready(itx_step_ready),
      .i_retire_valid(itx_retire_valid),
      .i_retire_task_last(itx_retire_task_last),
      .o_job_valid(seq_job_valid),
      .o_job(seq_job),
      .i_job_ready(acc_job_ready),
      .i_drained_valid(acc_drained_valid),
      .i_drained_buf(acc_drained_buf),
      .i_job_done_valid(vpu_job_done_valid),
      .i_job_done(vpu_job_done),
      .o_stall_load(seq_stall_load),
      .o_stall_store(seq_stall_store)
  );

  pnp_dma u_dma (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_axi_awid(o_axi_awid),
      .o_axi_awaddr(o_axi_awaddr),
      .o_axi_awlen(o_axi_awlen),
      .o_axi_awsize(o_axi_awsize),
      .o_axi_awburst(o_axi_awburst),
      .o_axi_awlock(o_axi_awlock),
      .o_axi_awcache(o_axi_awcache),
      .o_axi_awprot(o_axi_awprot),
      .o_axi_awvalid(dma_axi_awvalid),
      .i_axi_awready(i_axi_awready),
      .o_axi_wdata(o_axi_wdata),
      .o_axi_wstrb(o_axi_wstrb),
      .o_axi_wlast(o_axi_wlast),
      .o_axi_wvalid(dma_axi_wvalid),
      .i_axi_wready(i_axi_wready),
      .i_axi_bid(i_axi_bid),
      .i_axi_bresp(i_axi_bresp),
      .i_axi_bvalid(i_axi_bvalid),
      .o_axi_bready(dma_axi_bready),
      .o_axi_arid(o_axi_arid),
      .o_axi_araddr(o_axi_araddr),
      .o_axi_arlen(o_axi_arlen),
      .o_axi_arsize(o_axi_arsize),
      .o_axi_arburst(o_axi_arburst),
      .o_axi_arlock(o_axi_arlock),
      .o_axi_arcache(o_axi_arcache),
      .o_axi_arprot(o_axi_arprot),
      .o_axi_arvalid(dma_axi_arvalid),
      .i_axi_arready(i_axi_arready),
      .i_axi_rid(i_axi_rid),
      .i_axi_rdata(i_axi_rdata),
      .i_axi_rresp(i_axi_rresp),
      .i_axi_rlast(i_axi_rlast),
      .i_axi_rvalid(i_axi_rvalid),
      .o_axi_rready(dma_axi_rready),
      .i_fetch_valid(cmd_fetch_valid),
      .i_fetch_addr(cmd_fetch_addr),
      .i_fetch_idx(cmd_fetch_idx),
      .o_fetch_ready(dma_fetch_ready),
      .o_fetch_beat_valid(dma_fetch_beat_valid),
      .o_fetch_beat_data(dma_fetch_beat_data),
      .o_fetch_beat_last(dma_fetch_beat_last),
      .i_load_valid(seq_load_valid),
      .i_load(seq_load),
      .o_load_ready(dma_load_ready),
      .o_load_done_valid(dma_load_done_valid),
      .o_load_done_slot(dma_load_done_slot),
      .i_store_valid(seq_store_valid),
      .i_store(seq_store),
      .o_store_ready(dma_store_ready),
      .o_store_read_done_valid(dma_store_read_done_valid),
      .o_store_read_done_slot(dma_store_read_done_slot),
      .o_store_done_valid(dma_store_done_valid),
      .o_store_done_idx(dma_store_done_idx),
      .o_store_done_last(dma_store_done_last),
      .o_err_valid(dma_err_valid),
      .o_err_code(dma_err_code),
      .o_err_idx(dma_err_idx),
      .o_err_addr(dma_err_addr),
      .i_abort(cmd_abort),
      .i_drop_valid(cmd_drop_valid),
      .i_drop_idx(cmd_drop_idx),
      .i_cons_idx(cmd_cons_idx),
      .i_ring_mask(cmd_ring_mask),
      .i_clear(cmd_clear),
      .o_idle(dma_idle),
      .o_spw_valid(dma_spw_valid),
      .o_spw_addr(dma_spw_addr),
      .o_spw_data(dma_spw_data),
      .i_spw_gnt(spad_dmw_gnt),
      .o_spr_valid(dma_spr_valid),
      .o_spr_addr(dma_spr_addr),
      .i_spr_gnt(spad_dmr_gnt),
      .i_spr_rdata(spad_dmr_rdata),
      .i_spr_rvalid(spad_dmr_rvalid),
      .o_wbw_valid(dma_wbw_valid),
      .o_wbw_addr(dma_wbw_addr),
      .o_wbw_data(dma_wbw_data),
      .o_pbw_valid(dma_pbw_valid),
      .o_pbw_addr(dma_pbw_addr),
      .o_pbw_data(dma_pbw_data),
      .o_stall_ar(dma_stall_ar),
      .o_stall_w(dma_stall_w)
  );

  pnp_spad u_spad (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_itx_valid(itx_sp_valid),
      .i_itx_addr(itx_sp_addr),
      .o_itx_gnt(spad_itx_gnt),
      .o_itx_rdata(spad_itx_rdata),
      .o_itx_rvalid(spad_itx_rvalid),
      .i_vpw_valid(vpu_spw_valid),
      .i_vpw_addr(vpu_spw_addr),
      .i_vpw_data(vpu_spw_data),
      .o_vpw_gnt(spad_vpw_gnt),
      .i_vpr_valid(vpu_spr_valid),
      .i_vpr_addr(vpu_spr_addr),
      .o_vpr_gnt(spad_vpr_gnt),
      .o_vpr_rdata(spad_vpr_rdata),
      .o_vpr_rvalid(spad_vpr_rvalid),
      .i_dmw_valid(dma_spw_valid),
      .i_dmw_addr(dma_spw_addr),
      .i_dmw_data(dma_spw_data),
      .o_dmw_gnt(spad_dmw_gnt),
      .i_dmr_valid(dma_spr_valid),
      .i_dmr_addr(dma_spr_addr),
      .o_dmr_gnt(spad_dmr_gnt),
      .o_dmr_rdata(spad_dmr_rdata),
      .o_dmr_rvalid(spad_dmr_rvalid),
      .i_wbw_valid(dma_wbw_valid),
      .i_wbw_addr(dma_wbw_addr),
      .i_wbw_data(dma_wbw_data),
      .i_wbr_valid(ktx_wbr_valid),
      .i_wbr_addr(ktx_wbr_addr),
      .o_wbr_rdata(spad_wbr_rdata),
      .o_wbr_rvalid(spad_wbr_rvalid),
      .i_pbw_valid(dma_pbw_valid),
      .i_pbw_addr(dma_pbw_addr),
      .i_pbw_data(dma_pbw_data),
      .i_pbr_valid(vpu_pbr_valid),
      .i_pbr_addr(vpu_pbr_addr),
      .o_pbr_rdata(spad_pbr_rdata),
      .o_pbr_rvalid(spad_pbr_rvalid)
  );

  pnp_itx u_itx (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_step_valid(seq_step_valid),
      .i_step(seq_step),
      .o_step_ready(itx_step_ready),
      .o_sp_valid(itx_sp_valid),
      .o_sp_addr(itx_sp_addr),
      .i_sp_gnt(spad_itx_gnt),
      .i_sp_rdata(spad_itx_rdata),
      .i_sp_rvalid(spad_itx_rvalid),
      .o_v_valid(itx_v_valid),
      .o_v_step(itx_v_step),
      .o_v_data(itx_v_data),
      .o_v_pair(itx_v_pair),
      .o_retire_valid(itx_retire_valid),
      .o_retire_task_last(itx_retire_task_last),
      .i_clear(cmd_clear),
      .o_idle(itx_idle)
  );

  pnp_ktx u_ktx (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_kreq_valid(seq_kreq_valid),
      .i_kreq(seq_kreq),
      .o_kreq_ready(ktx_kreq_ready),
      .o_kset_full(ktx_kset_full),
      .o_wbr_valid(ktx_wbr_valid),
      .o_wbr_addr(ktx_wbr_addr),
      .i_wbr_rdata(spad_wbr_rdata),
      .i_wbr_rvalid(spad_wbr_rvalid),
      .o_wset_valid(ktx_wset_valid),
      .o_wset_group(ktx_wset_group),
      .o_wset_all(ktx_wset_all),
      .o_wset_data(ktx_wset_data),
      .o_wset_sel(ktx_wset_sel),
      .i_swapped(mac_swapped),
      .o_wsum_valid(ktx_wsum_valid),
      .o_wsum_buf(ktx_wsum_buf),
      .o_wsum(ktx_wsum),
      .i_wsum_ready(vpu_wsum_ready),
      .i_clear(cmd_clear),
      .o_idle(ktx_idle)
  );

  pnp_mac u_mac (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_v_valid(itx_v_valid),
      .i_v_step(itx_v_step),
      .i_v_data(itx_v_data),
      .i_v_pair(itx_v_pair),
      .i_wset_valid(ktx_wset_valid),
      .i_wset_group(ktx_wset_group),
      .i_wset_all(ktx_wset_all),
      .i_wset_data(ktx_wset_data),
      .i_wset_sel(ktx_wset_sel),
      .o_swapped(mac_swapped),
      .o_p_valid(mac_p_valid),
      .o_p_step(mac_p_step),
      .o_p_data(mac_p_data),
      .o_busy(mac_busy),
      .i_clear(cmd_clear),
      .o_idle(mac_idle)
  );

  pnp_acc u_acc (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_p_valid(mac_p_valid),
      .i_p_step(mac_p_step),
      .i_p_data(mac_p_data),
      .i_job_valid(seq_job_valid),
      .i_job(seq_job),
      .o_job_ready(acc_job_ready),
      .o_drain_valid(acc_drain_valid),
      .o_drain(acc_drain),
      .i_drain_ready(vpu_drain_ready),
      .o_drained_valid(acc_drained_valid),
      .o_drained_buf(acc_drained_buf),
      .i_clear(cmd_clear),
      .o_idle(acc_idle)
  );

  pnp_vpu u_vpu (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_drain_valid(acc_drain_valid),
      .i_drain(acc_drain),
      .o_drain_ready(vpu_drain_ready),
      .i_wsum_valid(ktx_wsum_valid),
      .i_wsum_buf(ktx_wsum_buf),
      .i_wsum(ktx_wsum),
      .o_wsum_ready(vpu_wsum_ready),
      .o_pbr_valid(vpu_pbr_valid),
      .o_pbr_addr(vpu_pbr_addr),
      .i_pbr_rdata(spad_pbr_rdata),
      .i_pbr_rvalid(spad_pbr_rvalid),
      .o_spw_valid(vpu_spw_valid),
      .o_spw_addr(vpu_spw_addr),
      .o_spw_data(vpu_spw_data),
      .i_spw_gnt(spad_vpw_gnt),
      .o_spr_valid(vpu_spr_valid),
      .o_spr_addr(vpu_spr_addr),
      .i_spr_gnt(spad_vpr_gnt),
      .i_spr_rdata(spad_vpr_rdata),
      .i_spr_rvalid(spad_vpr_rvalid),
      .o_job_done_valid(vpu_job_done_valid),
      .o_job_done(vpu_job_done),
      .i_clear(cmd_clear),
      .o_idle(vpu_idle)
  );

  // Check handshakes in reset
  assert property (@(posedge i_clk) !i_rst_n |-> !o_apb_pready)
  else $error("pnp_top: PREADY high in reset");
  assert property (@(posedge i_clk) !i_rst_n |-> !o_axi_awvalid && !o_axi_wvalid && !o_axi_arvalid)
  else $error("pnp_top: AXI valid high in reset");
  assert property (@(posedge i_clk) !i_rst_n |-> !o_axi_bready && !o_axi_rready)
  else $error("pnp_top: AXI ready high in reset");

endmodule
