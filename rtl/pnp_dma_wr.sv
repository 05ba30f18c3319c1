// DMA write engine

// verilator lint_off PINCONNECTEMPTY
// Queue status outputs that a queue's user does not need are left open

module pnp_dma_wr
  import pnp_pkg::*;
  import pnp_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_axi_rst_n,
    input logic i_task_push,
    input idx_t i_task_idx,
    input logic i_task_last,
    output tag_t o_task_tag,
    output logic o_task_room,
    output logic o_slot_avail,
    output logic [2:0] o_slot_id,
    input logic i_slot_take,
    input logic i_stage_we,
    input logic [6:0] i_stage_addr,
    input logic [AXI_DW+AXI_SW-1:0] i_stage_data,
    input logic i_aw_push,
    input aw_entry_t i_aw_entry,
    output logic o_aw_full,
    input logic i_abort,
    input logic i_drop_valid,
    input idx_t i_drop_idx,
    input idx_t i_cons_idx,
    input idx_t i_ring_mask,
    output logic [AXI_IDW-1:0] o_axi_awid,
    output addr_t o_axi_awaddr,
    output logic [7:0] o_axi_awlen,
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
    output logic o_done_valid,
    output idx_t o_done_idx,
    output logic o_done_last,
    output logic o_err_valid,
    output err_t o_err,
    output logic o_idle
);

  localparam int unsigned SLOT_W = $clog2(WR_SLOTS);
  localparam int unsigned BEAT_W = $clog2(BURST_MAX);
  localparam int unsigned AW_DEPTH = 8;
  localparam int unsigned W_DEPTH = 4;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [BEAT_W-1:0] len;
  } wq_t;

  typedef struct packed {
    logic [AXI_SW-1:0] strb;
    logic [AXI_DW-1:0] data;
    logic last;
  } wbeat_t;

  // Write slots
  logic [WR_SLOTS-1:0] busy_r;
  idx_t slot_idx_r[WR_SLOTS];
  addr_t slot_addr_r[WR_SLOTS];
  tag_t slot_tag_r[WR_SLOTS];

  // Address channel
  logic aw_valid_r;
  logic [SLOT_W-1:0] aw_slot_r;
  addr_t aw_addr_r;
  logic [BEAT_W-1:0] aw_len_r;

  // Data channel
  logic w_active_r;
  logic [SLOT_W-1:0] w_slot_r;
  logic [BEAT_W-1:0] w_beat_r;
  logic [BEAT_W-1:0] w_len_r;
  logic ram_rd_pending_r;
  logic ram_rd_last_r;

  // Store tasks in order
  logic [TAG_W:0] trk_wr_r;
  logic [TAG_W:0] trk_rd_r;
  idx_t trk_idx_r[STORES];
  logic [STORES-1:0] trk_last_r;
  logic [STORES-1:0] trk_all_r;
  logic [SLOT_W:0] trk_open_r[STORES];

  logic err_valid_r;
  err_t err_r;
  logic done_valid_r;
  idx_t done_idx_r;
  logic done_last_r;

  logic aw_empty;
  logic aw_full;
  aw_entry_t aw_head;
  logic aw_pop;
  logic aw_dropped;
  logic aw_issue;
  logic aw_drop;
  logic aw_fire;
  logic wq_empty;
  wq_t wq_head;
  wq_t wq_in;
  logic wq_take;
  logic ram_rd;
  logic w_beat_done;
  logic wout_empty;
  logic [$clog2(W_DEPTH):0] wout_count;
  wbeat_t wout_head;
  wbeat_t wout_in;
  logic w_out_valid_r;
  wbeat_t w_out_r;
  logic w_out_load;
  logic [AXI_DW+AXI_SW-1:0] ram_rdata;
  logic w_fire;
  logic b_valid_r;
  logic [AXI_IDW-1:0] b_id_r;
  logic [1:0] b_resp_r;
  logic b_fire;
  logic [SLOT_W-1:0] b_slot;
  logic trk_done;
  tag_t trk_head;
  logic [SLOT_W-1:0] free_slot;
  logic free_any;

  // Lowest free write slot
  always_comb begin
    free_any  = 1'b0;
    free_slot = '0;
    for (int s = WR_SLOTS - 1; s >= 0; s--) begin
      if (!busy_r[s]) begin
        free_any  = 1'b1;
        free_slot = SLOT_W'(s);
      end
    end
  end

  assign o_slot_avail = free_any;
  assign o_slot_id = free_slot;

  // Staged bursts and task markers
  pnp_fifo #(
      .WIDTH($bits(aw_entry_t)),
      .DEPTH(AW_DEPTH)
  ) u_aw_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (i_aw_push),
      .i_data (i_aw_entry),
      .i_pop  (aw_pop),
      .o_data (aw_head),
      .o_empty(aw_empty),
      .o_full (aw_full),
      .o_count()
  );

  assign o_aw_full = aw_full;
  assign aw_dropped = i_abort || (i_drop_valid && age_ge(
      aw_head.desc_idx, i_drop_idx, i_cons_idx, i_ring_mask
  ));
  assign aw_issue = !aw_empty && !aw_head.marker && !aw_dropped && (!aw_valid_r || i_axi_awready);
  assign aw_drop = !aw_empty && !aw_head.marker && aw_dropped;
  assign aw_pop = !aw_empty && (aw_head.marker || aw_drop || aw_issue);
  assign aw_fire = aw_valid_r && i_axi_awready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
    end else if (aw_issue) begin
      aw_valid_r <= 1'b1;
    end else if (i_axi_awready) begin
      aw_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_issue) begin
      aw_slot_r <= aw_head.slot;
      aw_addr_r <= aw_head.addr;
      aw_len_r  <= aw_head.len;
    end
  end

  // Take each B response into a register first. BREADY is always high, so
  // the register only delays the slot's release by one cycle.
  always_ff @(posedge i_clk) begin
    if (!i_axi_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= i_axi_bvalid;
    end
  end

  always_ff @(posedge i_clk) begin
    b_id_r   <= i_axi_bid;
    b_resp_r <= i_axi_bresp;
  end

  // Slot state
  assign b_fire = b_valid_r;
  assign b_slot = b_id_r[SLOT_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      for (int s = 0; s < WR_SLOTS; s++) begin
        if (i_slot_take && (o_slot_id == SLOT_W'(s))) begin
          busy_r[s] <= 1'b1;
        end else if ((b_fire && (b_slot == SLOT_W'(s))) ||
                     (aw_drop && (aw_head.slot == SLOT_W'(s)))) begin
          busy_r[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_issue) begin
      slot_idx_r[aw_head.slot]  <= aw_head.desc_idx;
      slot_addr_r[aw_head.slot] <= aw_head.addr;
      slot_tag_r[aw_head.slot]  <= aw_head.tag;
    end
  end

  // Staging buffer
  pnp_ram_2p #(
      .DEPTH(WR_SLOTS * BURST_MAX),
      .WIDTH(AXI_DW + AXI_SW)
  ) u_wbuf (
      .i_clk(i_clk),
      .i_re(ram_rd),
      .i_raddr({w_slot_r, w_beat_r}),
      .o_rdata(ram_rdata),
      .i_we(i_stage_we),
      .i_waddr(i_stage_addr),
      .i_wdata(i_stage_data)
  );

  // Queue accepted bursts
  assign wq_in.slot = aw_slot_r;
  assign wq_in.len  = aw_len_r;

  pnp_fifo #(
      .WIDTH($bits(wq_t)),
      .DEPTH(WR_SLOTS)
  ) u_wq_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (aw_fire),
      .i_data (wq_in),
      .i_pop  (wq_take),
      .o_data (wq_head),
      .o_empty(wq_empty),
      .o_full (),
      .o_count()
  );

  // Read staged beats ahead
  assign ram_rd = w_active_r && ((wout_count + ($bits(
      wout_count
  ))'(ram_rd_pending_r)) < ($bits(
      wout_count
  ))'(W_DEPTH));
  assign w_beat_done = ram_rd && (w_beat_r == w_len_r);
  assign wq_take = !wq_empty && (!w_active_r || w_beat_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_active_r <= 1'b0;
      ram_rd_pending_r <= 1'b0;
    end else begin
      ram_rd_pending_r <= ram_rd;
      if (wq_take) begin
        w_active_r <= 1'b1;
      end else if (w_beat_done) begin
        w_active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wq_take) begin
      w_slot_r <= wq_head.slot;
      w_len_r  <= wq_head.len;
      w_beat_r <= '0;
    end else if (ram_rd) begin
      w_beat_r <= w_beat_r + 1'b1;
    end
    if (ram_rd) begin
      ram_rd_last_r <= w_beat_done;
    end
  end

  assign wout_in.strb = ram_rdata[AXI_DW+:AXI_SW];
  assign wout_in.data = ram_rdata[AXI_DW-1:0];
  assign wout_in.last = ram_rd_last_r;
  assign w_fire = w_out_valid_r && i_axi_wready;
  assign w_out_load = !wout_empty && (!w_out_valid_r || i_axi_wready);

  pnp_fifo #(
      .WIDTH($bits(wbeat_t)),
      .DEPTH(W_DEPTH)
  ) u_wout_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (ram_rd_pending_r),
      .i_data (wout_in),
      .i_pop  (w_out_load),
      .o_data (wout_head),
      .o_empty(wout_empty),
      .o_full (),
      .o_count(wout_count)
  );

  // Drive the data channel from a register, because the FIFO's read select
  // fans out to every data bit and misses the clock at the output port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_out_valid_r <= 1'b0;
    end else if (w_out_load) begin
      w_out_valid_r <= 1'b1;
    end else if (w_fire) begin
      w_out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_out_load) begin
      w_out_r <= wout_head;
    end
  end

  // Complete store tasks
  assign trk_head = trk_rd_r[TAG_W-1:0];
  assign trk_done = (trk_wr_r != trk_rd_r) && trk_all_r[trk_head] && (trk_open_r[trk_head] == '0);
  assign o_task_tag = trk_wr_r[TAG_W-1:0];
  assign o_task_room = (trk_wr_r - trk_rd_r) != (TAG_W + 1)'(STORES);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trk_wr_r  <= '0;
      trk_rd_r  <= '0;
      trk_all_r <= '0;
      for (int t = 0; t < STORES; t++) begin
        trk_open_r[t] <= '0;
      end
    end else begin
      if (i_task_push) begin
        trk_wr_r <= trk_wr_r + 1'b1;
        trk_all_r[o_task_tag] <= 1'b0;
      end
      if (trk_done) begin
        trk_rd_r <= trk_rd_r + 1'b1;
      end
      if (!aw_empty && aw_head.marker) begin
        trk_all_r[aw_head.tag] <= 1'b1;
      end
      for (int t = 0; t < STORES; t++) begin
        trk_open_r[t] <= trk_open_r[t] + (SLOT_W + 1)'(aw_issue && (aw_head.tag == TAG_W'(t))) -
            (SLOT_W + 1)'(b_fire && (slot_tag_r[b_slot] == TAG_W'(t)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_task_push) begin
      trk_idx_r[o_task_tag]  <= i_task_idx;
      trk_last_r[o_task_tag] <= i_task_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
      err_valid_r  <= 1'b0;
    end else begin
      done_valid_r <= trk_done;
      err_valid_r  <= b_fire && b_resp_r[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (trk_done) begin
      done_idx_r  <= trk_idx_r[trk_head];
      done_last_r <= trk_last_r[trk_head];
    end
    if (b_fire) begin
      err_r.code <= b_resp_r[0] ? ERR_WR_DECERR : ERR_WR_SLVERR;
      err_r.idx  <= slot_idx_r[b_slot];
      err_r.addr <= slot_addr_r[b_slot];
    end
  end

  assign o_axi_awid = AXI_IDW'(aw_slot_r);
  assign o_axi_awaddr = aw_addr_r;
  assign o_axi_awlen = 8'(aw_len_r);
  assign o_axi_awvalid = aw_valid_r;
  assign o_axi_wdata = w_out_r.data;
  assign o_axi_wstrb = w_out_r.strb;
  assign o_axi_wlast = w_out_r.last;
  assign o_axi_wvalid = w_out_valid_r;
  assign o_axi_bready = 1'b1;
  assign o_done_valid = done_valid_r;
  assign o_done_idx = done_idx_r;
  assign o_done_last = done_last_r;
  assign o_err_valid = err_valid_r;
  assign o_err = err_r;
  assign o_idle = (busy_r == '0) && aw_empty && (trk_wr_r == trk_rd_r) && !aw_valid_r &&
      wq_empty && !w_active_r && wout_empty && !w_out_valid_r && !ram_rd_pending_r;

  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_fire |-> busy_r[b_slot] &&
                   (b_id_r < AXI_IDW'(WR_SLOTS)))
  else $error("pnp_dma_wr: B response for idle AWID %0h", $sampled(b_id_r));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_take |-> o_slot_avail)
  else $error("pnp_dma_wr: write slot taken while none is free");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_task_push |-> o_task_room)
  else $error("pnp_dma_wr: store tracker overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_awvalid && !i_axi_awready |=>
                   o_axi_awvalid && $stable(
      o_axi_awaddr
  ) && $stable(
      o_axi_awid
  ) && $stable(
      o_axi_awlen
  ))
  else $error("pnp_dma_wr: AW changed before its handshake");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_awvalid |->
                   (o_axi_awaddr[PAGE_W-1:OFFSET_W] + (PAGE_W - OFFSET_W)'(o_axi_awlen)) >= o_axi_awaddr[PAGE_W-1:OFFSET_W])
  else $error("pnp_dma_wr: write burst crosses 4 KiB");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_wvalid |-> o_axi_wstrb != '0)
  else $error("pnp_dma_wr: W beat with no strobe");

endmodule

// verilator lint_on PINCONNECTEMPTY
