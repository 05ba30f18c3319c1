// AXI4 DMA

// verilator lint_off PINCONNECTEMPTY
// Queue status outputs that a queue's user does not need are left open

module pnp_dma
  import pnp_pkg::*;
  import pnp_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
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
    input logic i_fetch_valid,
    input addr_t i_fetch_addr,
    input idx_t i_fetch_idx,
    output logic o_fetch_ready,
    output logic o_fetch_beat_valid,
    output logic [AXI_DW-1:0] o_fetch_beat_data,
    output logic o_fetch_beat_last,
    input logic i_load_valid,
    input dma_task_t i_load,
    output logic o_load_ready,
    output logic o_load_done_valid,
    output slot_e o_load_done_slot,
    input logic i_store_valid,
    input dma_task_t i_store,
    output logic o_store_ready,
    output logic o_store_read_done_valid,
    output slot_e o_store_read_done_slot,
    output logic o_store_done_valid,
    output idx_t o_store_done_idx,
    output logic o_store_done_last,
    output logic o_err_valid,
    output err_code_e o_err_code,
    output idx_t o_err_idx,
    output addr_t o_err_addr,
    input logic i_abort,
    input logic i_drop_valid,
    input idx_t i_drop_idx,
    input idx_t i_cons_idx,
    input idx_t i_ring_mask,
    input logic i_clear,
    output logic o_idle,
    output logic [DMA_WR_PORTS-1:0] o_spw_valid,
    output spad_addr_t [DMA_WR_PORTS-1:0] o_spw_addr,
    output spad_word_t [DMA_WR_PORTS-1:0] o_spw_data,
    input logic [DMA_WR_PORTS-1:0] i_spw_gnt,
    output logic [DMA_RD_PORTS-1:0] o_spr_valid,
    output spad_addr_t [DMA_RD_PORTS-1:0] o_spr_addr,
    input logic [DMA_RD_PORTS-1:0] i_spr_gnt,
    input spad_word_t [DMA_RD_PORTS-1:0] i_spr_rdata,
    input logic [DMA_RD_PORTS-1:0] i_spr_rvalid,
    output logic o_wbw_valid,
    output wbuf_addr_t o_wbw_addr,
    output wbuf_word_t o_wbw_data,
    output logic o_pbw_valid,
    output pbuf_addr_t o_pbw_addr,
    output pbuf_word_t o_pbw_data,
    output logic o_stall_ar,
    output logic o_stall_w
);

  localparam int unsigned ERR_DEPTH = 32;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MODIFIABLE = 4'b0011;

  // Clear returns every queue to its reset state
  logic rst_n;
  assign rst_n = i_rst_n && !i_clear;

  logic ld_walk_ready;
  logic ld_row_valid;
  row_t ld_row;
  logic ld_row_ready;
  logic ld_walk_idle;
  logic ld_burst_valid;
  ld_burst_row_t ld_burst;
  logic ld_burst_pop;
  logic ld_align_valid;
  ld_align_row_t ld_align;
  logic ld_align_pop;
  ld_align_task_t ld_align_task;
  logic ld_task_pop;
  logic ld_row_idle;
  logic rd_spr_valid;
  spad_addr_t [1:0] rd_spr_addr;
  logic rd_beat_valid;
  logic [AXI_DW-1:0] rd_beat_data;
  logic rd_beat_pop;
  logic rd_err_valid;
  err_t rd_err;
  logic rd_idle;
  logic la_src_pop;
  logic la_spw_valid;
  logic [1:0] la_spw_en;
  spad_addr_t [1:0] la_spw_addr;
  spad_word_t [1:0] la_spw_data;
  logic la_done_valid;
  slot_e la_done_slot;
  logic la_idle;

  logic st_walk_ready;
  logic st_row_valid;
  row_t st_row;
  logic st_row_ready;
  logic st_walk_idle;
  logic sr_spr_valid;
  logic [1:0] sr_spr_en;
  spad_addr_t [1:0] sr_spr_addr;
  logic sr_align_valid;
  st_align_row_t sr_align;
  logic sr_align_pop;
  logic sr_idle;
  logic sa_src_pop;
  logic sa_slot_take;
  logic sa_stage_we;
  logic [6:0] sa_stage_addr;
  logic [AXI_DW+AXI_SW-1:0] sa_stage_data;
  logic sa_aw_push;
  aw_entry_t sa_aw_entry;
  logic sa_spw_valid;
  logic [1:0] sa_spw_en;
  spad_addr_t [1:0] sa_spw_addr;
  spad_word_t [1:0] sa_spw_data;
  logic sa_read_done_valid;
  slot_e sa_read_done_slot;
  logic sa_idle;
  tag_t wr_task_tag;
  logic wr_task_room;
  logic wr_slot_avail;
  logic [2:0] wr_slot_id;
  logic wr_aw_full;
  logic wr_err_valid;
  err_t wr_err;
  logic wr_idle;

  logic [1:0] spr_ready;
  logic [1:0] spr_beat_valid;
  logic [1:0][AXI_DW-1:0] spr_beat_data;
  logic spr_idle;
  logic [1:0] spw_ready;

  logic load_take;
  logic store_take;

  logic drop_valid_r;
  idx_t drop_idx_r;
  idx_t cons_idx_r;
  idx_t ring_mask_r;

  // Register the drop inputs, which fan out to every stage. A drop then takes
  // effect one cycle after the error is recorded, and a burst issued in that
  // cycle drains like any other.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_valid_r <= 1'b0;
    end else begin
      drop_valid_r <= i_drop_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    drop_idx_r  <= i_drop_idx;
    cons_idx_r  <= i_cons_idx;
    ring_mask_r <= i_ring_mask;
  end

  logic  load_done_valid_r;
  slot_e load_done_slot_r;
  logic  read_done_valid_r;
  slot_e read_done_slot_r;

  // Take tasks unless aborting
  assign o_load_ready = ld_walk_ready && !i_abort;
  assign load_take = i_load_valid && o_load_ready;
  assign o_store_ready = st_walk_ready && wr_task_room && !i_abort;
  assign store_take = i_store_valid && o_store_ready;

  // Load path
  pnp_dma_walk u_ld_walk (
      .i_clk(i_clk),
      .i_rst_n(rst_n),
      .i_task_valid(i_load_valid && !i_abort),
      .i_task(i_load),
      .i_tag('0),
      .o_task_ready(ld_walk_ready),
      .o_row_valid(ld_row_valid),
      .o_row(ld_row),
      .i_row_ready(ld_row_ready),
      .o_idle(ld_walk_idle)
  );

  pnp_dma_ldrow u_ld_row (
      .i_clk(i_clk),
      .i_rst_n(rst_n),
      .i_row_valid(ld_row_valid),
      .i_row(ld_row),
      .o_row_ready(ld_row_ready),
      .i_abort(i_abort),
      .i_drop_valid(drop_valid_r),
      .i_drop_idx(drop_idx_r),
      .i_cons_idx(cons_idx_r),
      .i_ring_mask(ring_mask_r),
      .o_burst_valid(ld_burst_valid),
      .o_burst(ld_burst),
      .i_burst_pop(ld_burst_pop),
      .o_align_valid(ld_align_valid),
      .o_align(ld_align),
      .i_align_pop(ld_align_pop),
      .o_task(ld_align_task),
      .i_task_pop(ld_task_pop),
      .o_idle(ld_row_idle)
  );

  pnp_dma_rd u_rd (
      .i_clk(i_clk),
      .i_rst_n(rst_n),
      .i_axi_rst_n(i_rst_n),
      .i_burst_valid(ld_burst_valid),
      .i_burst(ld_burst),
      .o_burst_pop(ld_burst_pop),
      .i_fetch_valid(i_fetch_valid),
      .i_fetch_addr(i_fetch_addr),
      .i_fetch_idx(i_fetch_idx),
      .o_fetch_ready(o_fetch_ready),
      .o_fetch_beat_valid(o_fetch_beat_valid),
      .o_fetch_beat_data(o_fetch_beat_data),
      .o_fetch_beat_last(o_fetch_beat_last),
      .i_abort(i_abort),
      .i_drop_valid(drop_valid_r),
      .i_drop_idx(drop_idx_r),
      .i_cons_idx(cons_idx_r),
      .i_ring_mask(ring_mask_r),
      .o_axi_arid(o_axi_arid),
      .o_axi_araddr(o_axi_araddr),
      .o_axi_arlen(o_axi_arlen),
      .o_axi_arvalid(o_axi_arvalid),
      .i_axi_arready(i_axi_arready),
      .i_axi_rid(i_axi_rid),
      .i_axi_rdata(i_axi_rdata),
      .i_axi_rresp(i_axi_rresp),
      .i_axi_rlast(i_axi_rlast),
      .i_axi_rvalid(i_axi_rvalid),
      .o_axi_rready(o_axi_rready),
      .o_spr_valid(rd_spr_valid),
      .o_spr_addr(rd_spr_addr),
      .i_spr_ready(spr_ready[0]),
      .o_beat_valid(rd_beat_valid),
      .o_beat_data(rd_beat_data),
      .i_beat_pop(rd_beat_pop),
      .o_err_valid(rd_err_valid),
      .o_err(rd_err),
      .o_idle(rd_idle)
  );

  pnp_dma_ldalign u_ld_align (
      .i_clk(i_clk),
      .i_rst_n(rst_n),
      .i_row_valid(ld_align_valid),
      .i_row(ld_align),
      .o_row_pop(ld_align_pop),
      .i_task(ld_align_task),
      .o_task_pop(ld_task_pop),
      .i_beat_valid(rd_beat_valid),
      .i_beat_data(rd_beat_data),
      .o_beat_pop(rd_beat_pop),
      .i_src_valid(spr_beat_valid[0]),
      .i_src_data(spr_beat_data[0]),
      .o_src_pop(la_src_pop),
      .i_abort(i_abort),
      .i_drop_valid(drop_valid_r),
      .i_drop_idx(drop_idx_r),
      .i_cons_idx(cons_idx_r),
      .i_ring_mask(ring_mask_r),
      .o_spw_valid(la_spw_valid),
      .o_spw_en(la_spw_en),
      .o_spw_addr(la_spw_addr),
      .o_spw_data(la_spw_data),
      .i_spw_ready(spw_ready[0]),
      .o_wbw_valid(o_wbw_valid),
      .o_wbw_addr(o_wbw_addr),
      .o_wbw_data(o_wbw_data),
      .o_pbw_valid(o_pbw_valid),
      .o_pbw_addr(o_pbw_addr),
      .o_pbw_data(o_pbw_data),
      .o_done_valid(la_done_valid),
      .o_done_slot(la_done_slot),
      .o_idle(la_idle)
  );

  // Store path
  pnp_dma_walk u_st_walk (
      .i_clk(i_clk),
      .i_rst_n(rst_n),
      .i_task_valid(i_store_valid && !i_abort && wr_task_room),
      .i_task(i_store),
      .i_tag(wr_task_tag),
      .o_task_ready(st_walk_ready),
      .o_row_valid(st_row_valid),
      .o_row(st_row),
      .i_row_ready(st_row_ready),
      .o_idle(st_walk_idle)
  );

  pnp_dma_strow u_st_row (
      .i_clk(i_clk),
      .i_rst_n(rst_n),
      .i_row_valid(st_row_valid),
      .i_row(st_row),
      .o_row_ready(st_row_ready),
      .i_abort(i_abort),
      .i_drop_valid(drop_valid_r),
      .i_drop_idx(drop_idx_r),
      .i_cons_idx(cons_idx_r),
      .i_ring_mask(ring_mask_r),
      .o_spr_valid(sr_spr_valid),
      .o_spr_en(sr_spr_en),
      .o_spr_addr(sr_spr_addr),
      .i_spr_ready(spr_ready[1]),
      .o_align_valid(sr_align_valid),
      .o_align(sr_align),
      .i_align_pop(sr_align_pop),
      .o_idle(sr_idle)
  );

  pnp_dma_stalign u_st_align (
      .i_clk(i_clk),
      .i_rst_n(rst_n),
      .i_row_valid(sr_align_valid),
      .i_row(sr_align),
      .o_row_pop(sr_align_pop),
      .i_src_valid(spr_beat_valid[1]),
      .i_src_data(spr_beat_data[1]),
      .o_src_pop(sa_src_pop),
      .i_abort(i_abort),
      .i_drop_valid(drop_valid_r),
      .i_drop_idx(drop_idx_r),
      .i_cons_idx(cons_idx_r),
      .i_ring_mask(ring_mask_r),
      .i_slot_avail(wr_slot_avail),
      .i_slot_id(wr_slot_id),
      .o_slot_take(sa_slot_take),
      .o_stage_we(sa_stage_we),
      .o_stage_addr(sa_stage_addr),
      .o_stage_data(sa_stage_data),
      .o_aw_push(sa_aw_push),
      .o_aw_entry(sa_aw_entry),
      .i_aw_full(wr_aw_full),
      .o_spw_valid(sa_spw_valid),
      .o_spw_en(sa_spw_en),
      .o_spw_addr(sa_spw_addr),
      .o_spw_data(sa_spw_data),
      .i_spw_ready(spw_ready[1]),
      .o_read_done_valid(sa_read_done_valid),
      .o_read_done_slot(sa_read_done_slot),
      .o_idle(sa_idle)
  );

  pnp_dma_wr u_wr (
      .i_clk(i_clk),
      .i_rst_n(rst_n),
      .i_axi_rst_n(i_rst_n),
      .i_task_push(store_take),
      .i_task_idx(i_store.desc_idx),
      .i_task_last(i_store.desc_last),
      .o_task_tag(wr_task_tag),
      .o_task_room(wr_task_room),
      .o_slot_avail(wr_slot_avail),
      .o_slot_id(wr_slot_id),
      .i_slot_take(sa_slot_take),
      .i_stage_we(sa_stage_we),
      .i_stage_addr(sa_stage_addr),
      .i_stage_data(sa_stage_data),
      .i_aw_push(sa_aw_push),
      .i_aw_entry(sa_aw_entry),
      .o_aw_full(wr_aw_full),
      .i_abort(i_abort),
      .i_drop_valid(drop_valid_r),
      .i_drop_idx(drop_idx_r),
      .i_cons_idx(cons_idx_r),
      .i_ring_mask(ring_mask_r),
      .o_axi_awid(o_axi_awid),
      .o_axi_awaddr(o_axi_awaddr),
      .o_axi_awlen(o_axi_awlen),
      .o_axi_awvalid(o_axi_awvalid),
      .i_axi_awready(i_axi_awready),
      .o_axi_wdata(o_axi_wdata),
      .o_axi_wstrb(o_axi_wstrb),
      .o_axi_wlast(o_axi_wlast),
      .o_axi_wvalid(o_axi_wvalid),
      .i_axi_wready(i_axi_wready),
      .i_axi_bid(i_axi_bid),
      .i_axi_bresp(i_axi_bresp),
      .i_axi_bvalid(i_axi_bvalid),
      .o_axi_bready(o_axi_bready),
      .o_done_valid(o_store_done_valid),
      .o_done_idx(o_store_done_idx),
      .o_done_last(o_store_done_last),
      .o_err_valid(wr_err_valid),
      .o_err(wr_err),
      .o_idle(wr_idle)
  );

  // Scratchpad ports
  pnp_dma_spr u_spr (
      .i_clk(i_clk),
      .i_rst_n(rst_n),
      .i_valid({sr_spr_valid, rd_spr_valid}),
      .i_en({sr_spr_en, 2'b11}),
      .i_addr({sr_spr_addr, rd_spr_addr}),
      .o_ready(spr_ready),
      .o_beat_valid(spr_beat_valid),
      .o_beat_data(spr_beat_data),
      .i_beat_pop({sa_src_pop, la_src_pop}),
      .o_spr_valid(o_spr_valid),
      .o_spr_addr(o_spr_addr),
      .i_spr_gnt(i_spr_gnt),
      .i_spr_rdata(i_spr_rdata),
      .i_spr_rvalid(i_spr_rvalid),
      .o_idle(spr_idle)
  );

  pnp_dma_spw u_spw (
      .i_clk(i_clk),
      .i_rst_n(rst_n),
      .i_valid({sa_spw_valid, la_spw_valid}),
      .i_en({sa_spw_en, la_spw_en}),
      .i_addr({sa_spw_addr, la_spw_addr}),
      .i_data({sa_spw_data, la_spw_data}),
      .o_ready(spw_ready),
      .o_spw_valid(o_spw_valid),
      .o_spw_addr(o_spw_addr),
      .o_spw_data(o_spw_data),
      .i_spw_gnt(i_spw_gnt)
  );

  // Register the slot completions once more at the port, because the
  // sequencer's scoreboard logic behind them fills its own cycle. A slot is
  // then released one cycle later, which is always safe.
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      load_done_valid_r <= 1'b0;
      read_done_valid_r <= 1'b0;
    end else begin
      load_done_valid_r <= la_done_valid;
      read_done_valid_r <= sa_read_done_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    load_done_slot_r <= la_done_slot;
    read_done_slot_r <= sa_read_done_slot;
  end

  assign o_load_done_valid = load_done_valid_r;
  assign o_load_done_slot = load_done_slot_r;
  assign o_store_read_done_valid = read_done_valid_r;
  assign o_store_read_done_slot = read_done_slot_r;

  // Error queue
  logic err_empty;
  err_t err_out;

  pnp_dma_errq #(
      .DEPTH(ERR_DEPTH)
  ) u_errq (
      .i_clk(i_clk),
      .i_rst_n(rst_n),
      .i_rd_valid(rd_err_valid),
      .i_rd(rd_err),
      .i_wr_valid(wr_err_valid),
      .i_wr(wr_err),
      .o_err_valid(o_err_valid),
      .o_err(err_out),
      .o_empty(err_empty)
  );

  assign o_err_code = err_out.code;
  assign o_err_idx = err_out.idx;
  assign o_err_addr = err_out.addr;

  // Fixed burst attributes
  assign o_axi_awsize = 3'(OFFSET_W);
  assign o_axi_awburst = BURST_INCR;
  assign o_axi_awlock = 1'b0;
  assign o_axi_awcache = CACHE_MODIFIABLE;
  assign o_axi_awprot = 3'b000;
  assign o_axi_arsize = 3'(OFFSET_W);
  assign o_axi_arburst = BURST_INCR;
  assign o_axi_arlock = 1'b0;
  assign o_axi_arcache = CACHE_MODIFIABLE;
  assign o_axi_arprot = 3'b000;

  assign o_idle = ld_walk_idle && ld_row_idle && rd_idle && la_idle && st_walk_idle && sr_idle &&
      sa_idle && wr_idle && spr_idle && err_empty && !load_done_valid_r && !read_done_valid_r;
  assign o_stall_ar = o_axi_arvalid && !i_axi_arready;
  assign o_stall_w = o_axi_wvalid && !i_axi_wready;

  assert property (@(posedge i_clk) disable iff (!rst_n) load_take |-> !i_abort)
  else $error("pnp_dma: load accepted during an abort");
  assert property (@(posedge i_clk) disable iff (!rst_n) store_take |-> !i_abort)
  else $error("pnp_dma: store accepted during an abort");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> o_idle)
  else $error("pnp_dma: clear while busy");
  assert property (@(posedge i_clk) !i_rst_n |=> !o_axi_arvalid && !o_axi_awvalid && !o_axi_wvalid)
  else $error("pnp_dma: AXI valid high after a reset edge");

endmodule

// verilator lint_on PINCONNECTEMPTY
