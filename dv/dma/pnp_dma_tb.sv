// DMA testbench

module pnp_dma_tb;
  import pnp_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 4_000_000;
  localparam int unsigned SPAD_WORDS = 1 << SPAD_AW;

  // Clock and reset
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Settings from plusargs
  string test_name;
  int spad_gnt_pct;
  int errors;

  // AXI wires
  logic [AXI_IDW-1:0] awid;
  addr_t awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [AXI_DW-1:0] wdata;
  logic [AXI_SW-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AXI_IDW-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [AXI_IDW-1:0] arid;
  addr_t araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [AXI_IDW-1:0] rid;
  logic [AXI_DW-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  // Unit-side wires
  logic fetch_valid;
  addr_t fetch_addr;
  idx_t fetch_idx;
  logic fetch_ready;
  logic fetch_beat_valid;
  logic [AXI_DW-1:0] fetch_beat_data;
  logic fetch_beat_last;
  logic load_valid;
  dma_task_t load_task;
  logic load_ready;
  logic load_done_valid;
  slot_e load_done_slot;
  logic store_valid;
  dma_task_t store_task;
  logic store_ready;
  logic store_read_done_valid;
  slot_e store_read_done_slot;
  logic store_done_valid;
  idx_t store_done_idx;
  logic store_done_last;
  logic err_valid;
  err_code_e err_code;
  idx_t err_idx;
  addr_t err_addr;
  logic abort;
  logic drop_valid;
  idx_t drop_idx;
  idx_t cons_idx;
  idx_t ring_mask;
  logic clear;
  logic idle;
  logic [DMA_WR_PORTS-1:0] spw_valid;
  spad_addr_t [DMA_WR_PORTS-1:0] spw_addr;
  spad_word_t [DMA_WR_PORTS-1:0] spw_data;
  logic [DMA_WR_PORTS-1:0] spw_gnt;
  logic [DMA_RD_PORTS-1:0] spr_valid;
  spad_addr_t [DMA_RD_PORTS-1:0] spr_addr;
  logic [DMA_RD_PORTS-1:0] spr_gnt;
  spad_word_t [DMA_RD_PORTS-1:0] spr_rdata;
  logic [DMA_RD_PORTS-1:0] spr_rvalid;
  logic wbw_valid;
  wbuf_addr_t wbw_addr;
  wbuf_word_t wbw_data;
  logic pbw_valid;
  pbuf_addr_t pbw_addr;
  pbuf_word_t pbw_data;
  logic stall_ar;
  logic stall_w;

  logic dut_awvalid;
  logic dut_wvalid;
  logic dut_bready;
  logic dut_arvalid;
  logic dut_rready;

  // Gate the handshakes with the reset, as the top level does
  assign awvalid = dut_awvalid && rst_n;
  assign wvalid = dut_wvalid && rst_n;
  assign bready = dut_bready && rst_n;
  assign arvalid = dut_arvalid && rst_n;
  assign rready = dut_rready && rst_n;

  pnp_dma u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_axi_awid(awid),
      .o_axi_awaddr(awaddr),
      .o_axi_awlen(awlen),
      .o_axi_awsize(awsize),
      .o_axi_awburst(awburst),
      .o_axi_awlock(awlock),
      .o_axi_awcache(awcache),
      .o_axi_awprot(awprot),
      .o_axi_awvalid(dut_awvalid),
      .i_axi_awready(awready),
      .o_axi_wdata(wdata),
      .o_axi_wstrb(wstrb),
      .o_axi_wlast(wlast),
      .o_axi_wvalid(dut_wvalid),
      .i_axi_wready(wready),
      .i_axi_bid(bid),
      .i_axi_bresp(bresp),
      .i_axi_bvalid(bvalid),
      .o_axi_bready(dut_bready),
      .o_axi_arid(arid),
      .o_axi_araddr(araddr),
      .o_axi_arlen(arlen),
      .o_axi_arsize(arsize),
      .o_axi_arburst(arburst),
      .o_axi_arlock(arlock),
      .o_axi_arcache(arcache),
      .o_axi_arprot(arprot),
      .o_axi_arvalid(dut_arvalid),
      .i_axi_arready(arready),
      .i_axi_rid(rid),
      .i_axi_rdata(rdata),
      .i_axi_rresp(rresp),
      .i_axi_rlast(rlast),
      .i_axi_rvalid(rvalid),
      .o_axi_rready(dut_rready),
      .i_fetch_valid(fetch_valid),
      .i_fetch_addr(fetch_addr),
      .i_fetch_idx(fetch_idx),
      .o_fetch_ready(fetch_ready),
      .o_fetch_beat_valid(fetch_beat_valid),
      .o_fetch_beat_data(fetch_beat_data),
      .o_fetch_beat_last(fetch_beat_last),
      .i_load_valid(load_valid),
      .i_load(load_task),
      .o_load_ready(load_ready),
      .o_load_done_valid(load_done_valid),
      .o_load_done_slot(load_done_slot),
      .i_store_valid(store_valid),
      .i_store(store_task),
      .o_store_ready(store_ready),
      .o_store_read_done_valid(store_read_done_valid),
      .o_store_read_done_slot(store_read_done_slot),
      .o_store_done_valid(store_done_valid),
      .o_store_done_idx(store_done_idx),
      .o_store_done_last(store_done_last),
      .o_err_valid(err_valid),
      .o_err_code(err_code),
      .o_err_idx(err_idx),
      .o_err_addr(err_addr),
      .i_abort(abort),
      .i_drop_valid(drop_valid),
      .i_drop_idx(drop_idx),
      .i_cons_idx(cons_idx),
      .i_ring_mask(ring_mask),
      .i_clear(clear),
      .o_idle(idle),
      .o_spw_valid(spw_valid),
      .o_spw_addr(spw_addr),
      .o_spw_data(spw_data),
      .i_spw_gnt(spw_gnt),
      .o_spr_valid(spr_valid),
      .o_spr_addr(spr_addr),
      .i_spr_gnt(spr_gnt),
      .i_spr_rdata(spr_rdata),
      .i_spr_rvalid(spr_rvalid),
      .o_wbw_valid(wbw_valid),
      .o_wbw_addr(wbw_addr),
      .o_wbw_data(wbw_data),
      .o_pbw_valid(pbw_valid),
      .o_pbw_addr(pbw_addr),
      .o_pbw_data(pbw_data),
      .o_stall_ar(stall_ar),
      .o_stall_w(stall_w)
  );

  pnp_axi_mem u_mem (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_awid(awid),
      .i_awaddr(awaddr),
      .i_awlen(awlen),
      .i_awsize(awsize),
      .i_awburst(awburst),
      .i_awvalid(awvalid),
      .o_awready(awready),
      .i_wdata(wdata),
      .i_wstrb(wstrb),
      .i_wlast(wlast),
      .i_wvalid(wvalid),
      .o_wready(wready),
      .o_bid(bid),
      .o_bresp(bresp),
      .o_bvalid(bvalid),
      .i_bready(bready),
      .i_arid(arid),
      .i_araddr(araddr),
      .i_arlen(arlen),
      .i_arsize(arsize),
      .i_arburst(arburst),
      .i_arvalid(arvalid),
      .o_arready(arready),
      .o_rid(rid),
      .o_rdata(rdata),
      .o_rresp(rresp),
      .o_rlast(rlast),
      .o_rvalid(rvalid),
      .i_rready(rready)
  );

  pnp_axi_check u_check (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_awid(awid),
      .i_awaddr(awaddr),
      .i_awlen(awlen),
      .i_awsize(awsize),
      .i_awburst(awburst),
      .i_awlock(awlock),
      .i_awcache(awcache),
      .i_awprot(awprot),
      .i_awvalid(awvalid),
      .i_awready(awready),
      .i_wdata(wdata),
      .i_wstrb(wstrb),
      .i_wlast(wlast),
      .i_wvalid(wvalid),
      .i_wready(wready),
      .i_bid(bid),
      .i_bresp(bresp),
      .i_bvalid(bvalid),
      .i_bready(bready),
      .i_arid(arid),
      .i_araddr(araddr),
      .i_arlen(arlen),
      .i_arsize(arsize),
      .i_arburst(arburst),
      .i_arlock(arlock),
      .i_arcache(arcache),
      .i_arprot(arprot),
      .i_arvalid(arvalid),
      .i_arready(arready),
      .i_rid(rid),
      .i_rlast(rlast),
      .i_rvalid(rvalid),
      .i_rready(rready)
  );

  // Scratchpad model: random grants, fixed read latency
  spad_word_t spad[SPAD_WORDS];
  int unsigned spad_writes[int unsigned];
  logic [DMA_WR_PORTS-1:0] spw_gnt_en_r;
  logic [DMA_RD_PORTS-1:0] spr_gnt_en_r;
  logic [DMA_RD_PORTS-1:0] spr_v1_r;
  spad_addr_t [DMA_RD_PORTS-1:0] spr_a1_r;
  logic [DMA_RD_PORTS-1:0] spr_v2_r;
  spad_word_t [DMA_RD_PORTS-1:0] spr_d2_r;

  assign spw_gnt = spw_valid & spw_gnt_en_r;
  assign spr_gnt = spr_valid & spr_gnt_en_r;
  assign spr_rvalid = spr_v2_r;
  assign spr_rdata = spr_d2_r;

  always @(posedge clk) begin
    for (int w = 0; w < DMA_WR_PORTS; w++) begin
      spw_gnt_en_r[w] <= ($urandom_range(99) < spad_gnt_pct);
      if (spw_valid[w] && spw_gnt[w]) begin
        spad[spw_addr[w]] <= spw_data[w];
        spad_writes[spw_addr[w]] = spad_writes.exists(spw_addr[w]) ? spad_writes[spw_addr[w]] + 1 :
            1;
      end
    end
    for (int w = 0; w < DMA_RD_PORTS; w++) begin
      spr_gnt_en_r[w] <= ($urandom_range(99) < spad_gnt_pct);
      spr_v1_r[w] <= rst_n && spr_valid[w] && spr_gnt[w];
      spr_a1_r[w] <= spr_addr[w];
      spr_v2_r[w] <= rst_n && spr_v1_r[w];
      spr_d2_r[w] <= spad[spr_a1_r[w]];
    end
  end

  // Weight and parameter buffer models
  wbuf_word_t wbuf[1 << WBUF_AW];
  pbuf_word_t pbuf[1 << PBUF_AW];

  always @(posedge clk) begin
    if (wbw_valid) wbuf[wbw_addr] <= wbw_data;
    if (pbw_valid) pbuf[pbw_addr] <= pbw_data;
  end

  // Task drivers
  dma_task_t load_q[$];
  dma_task_t store_q[$];
  addr_t fetch_q[$];
  idx_t fetch_idx_q[$];

  // The first cycle after a reset always presents queued work
  logic rst_seen_r;
  logic hurry;
  always @(posedge clk) rst_seen_r <= rst_n;
  assign hurry = rst_n && !rst_seen_r;

  always @(posedge clk) begin
    if (!rst_n) begin
      load_valid  <= 1'b0;
      store_valid <= 1'b0;
      fetch_valid <= 1'b0;
    end else begin
      if (abort) begin
        load_valid <= 1'b0;
      end else if (!load_valid || load_ready) begin
        if (load_q.size() != 0 && (hurry || $urandom_range(3) != 0)) begin
          load_valid <= 1'b1;
          load_task  <= load_q.pop_front();
        end else begin
          load_valid <= 1'b0;
        end
      end
      if (abort) begin
        store_valid <= 1'b0;
      end else if (!store_valid || store_ready) begin
        if (store_q.size() != 0 && (hurry || $urandom_range(3) != 0)) begin
          store_valid <= 1'b1;
          store_task  <= store_q.pop_front();
        end else begin
          store_valid <= 1'b0;
        end
      end
      if (!fetch_valid || fetch_ready) begin
        if (fetch_q.size() != 0) begin
          fetch_valid <= 1'b1;
          fetch_addr  <= fetch_q.pop_front();
          fetch_idx   <= fetch_idx_q.pop_front();
        end else begin
          fetch_valid <= 1'b0;
        end
      end
    end
  end

  // Completion and error monitors
  slot_e load_done_q[$];
  idx_t store_done_q[$];
  logic store_done_last_q[$];
  slot_e read_done_q[$];
  logic [AXI_DW-1:0] fetch_beats_q[$];
  int fetch_last_count;
  err_code_e err_code_q[$];
  idx_t err_idx_q[$];
  addr_t err_addr_q[$];
  addr_t ar_addr_seen[$];
  int unsigned ar_len_seen[$];
  addr_t aw_addr_seen[$];
  int unsigned aw_len_seen[$];
  longint first_ar_cycle;
  longint last_r_cycle;
  longint r_beats;
  int b_count;
  int rd_open;
  int both_errors;
  logic [15:0] err_order_q[$];
  int rd_open_max;

  always @(posedge clk) begin
    if (rst_n) begin
      if (load_done_valid) load_done_q.push_back(load_done_slot);
      if (store_done_valid) begin
        store_done_q.push_back(store_done_idx);
        store_done_last_q.push_back(store_done_last);
      end
      if (store_read_done_valid) read_done_q.push_back(store_read_done_slot);
      if (fetch_beat_valid) begin
        fetch_beats_q.push_back(fetch_beat_data);
        if (fetch_beat_last) fetch_last_count++;
      end
      if (err_valid) begin
        err_code_q.push_back(err_code);
        err_idx_q.push_back(err_idx);
        err_addr_q.push_back(err_addr);
      end
      if (arvalid && arready) begin
        ar_addr_seen.push_back(araddr);
        ar_len_seen.push_back(arlen);
        if (first_ar_cycle < 0) first_ar_cycle = cycle;
      end
      if (awvalid && awready) begin
        aw_addr_seen.push_back(awaddr);
        aw_len_seen.push_back(awlen);
      end
      if (bvalid && bready) b_count++;
      if (u_dut.rd_err_valid && u_dut.wr_err_valid) both_errors++;
      // Reports keep arrival order, a read error first within a cycle
      if (u_dut.rd_err_valid) err_order_q.push_back({u_dut.rd_err.code, u_dut.rd_err.idx});
      if (u_dut.wr_err_valid) err_order_q.push_back({u_dut.wr_err.code, u_dut.wr_err.idx});
      if (err_valid) begin
        if (err_order_q.size() == 0 || err_order_q[0] != {err_code, err_idx}) begin
          $display("ERROR error report code %0d index %0d out of arrival order", err_code, err_idx);
          errors++;
        end
        if (err_order_q.size() != 0) void'(err_order_q.pop_front());
      end
      rd_open = rd_open + ((arvalid && arready) ? 1 : 0) - ((rvalid && rready && rlast) ? 1 : 0);
      if (rd_open > rd_open_max) rd_open_max = rd_open;
      if (rvalid && rready) begin
        r_beats++;
        last_r_cycle = cycle;
      end
    end
  end

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

  `include "pnp_dma_tb_model.svh"
  `include "pnp_dma_tb_tests.svh"

endmodule
