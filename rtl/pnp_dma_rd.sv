// DMA read engine

// verilator lint_off PINCONNECTEMPTY
// Queue status outputs that a queue's user does not need are left open

module pnp_dma_rd
  import pnp_pkg::*;
  import pnp_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_axi_rst_n,
    input logic i_burst_valid,
    input ld_burst_row_t i_burst,
    output logic o_burst_pop,
    input logic i_fetch_valid,
    input addr_t i_fetch_addr,
    input idx_t i_fetch_idx,
    output logic o_fetch_ready,
    output logic o_fetch_beat_valid,
    output logic [AXI_DW-1:0] o_fetch_beat_data,
    output logic o_fetch_beat_last,
    input logic i_abort,
    input logic i_drop_valid,
    input idx_t i_drop_idx,
    input idx_t i_cons_idx,
    input idx_t i_ring_mask,
    output logic [AXI_IDW-1:0] o_axi_arid,
    output addr_t o_axi_araddr,
    output logic [7:0] o_axi_arlen,
    output logic o_axi_arvalid,
    input logic i_axi_arready,
    input logic [AXI_IDW-1:0] i_axi_rid,
    input logic [AXI_DW-1:0] i_axi_rdata,
    input logic [1:0] i_axi_rresp,
    input logic i_axi_rlast,
    input logic i_axi_rvalid,
    output logic o_axi_rready,
    output logic o_spr_valid,
    output spad_addr_t [1:0] o_spr_addr,
    input logic i_spr_ready,
    output logic o_beat_valid,
    output logic [AXI_DW-1:0] o_beat_data,
    input logic i_beat_pop,
    output logic o_err_valid,
    output err_t o_err,
    output logic o_idle
);

  localparam int unsigned SLOT_W = $clog2(RD_SLOTS);
  localparam int unsigned BEAT_W = $clog2(BURST_MAX);
  localparam int unsigned OUT_DEPTH = 4;
  localparam logic [7:0] FETCH_LEN = 8'(DESC_BEATS - 1);

  typedef struct packed {
    logic [AXI_DW-1:0] data;
    logic fetch;
    logic last;
  } rbeat_t;

  // Descriptor fetch request
  logic fetch_seen_r;
  addr_t fetch_addr_r;
  idx_t fetch_idx_r;

  // Row in hand
  logic row_active_r;
  beat_addr_t row_beat_r;
  elems_t row_left_r;
  idx_t row_idx_r;
  logic row_spad_r;
  logic row_join_r;
  logic row_close_r;
  logic row_marker_r;

  // Open burst
  logic open_r;
  beat_addr_t open_beat_r;
  logic [BEAT_W-1:0] open_end_r;
  idx_t open_idx_r;

  // Closed burst
  logic burst_valid_r;
  beat_addr_t burst_beat_r;
  logic [BEAT_W-1:0] burst_len_r;
  idx_t burst_idx_r;

  // Address channel
  logic ar_valid_r;
  logic [AXI_IDW-1:0] ar_id_r;
  addr_t ar_addr_r;
  logic [7:0] ar_len_r;

  // Scratchpad source request
  logic spr_valid_r;
  spad_addr_t [1:0] spr_addr_r;

  // Read slots
  logic [SLOT_W:0] alloc_r;
  logic [SLOT_W:0] retire_r;
  logic [BEAT_W-1:0] slot_len_r[RD_SLOTS];
  logic [BEAT_W:0] slot_rcvd_r[RD_SLOTS];
  logic [RD_SLOTS-1:0] slot_phantom_r;
  logic [RD_SLOTS-1:0] slot_fetch_r;
  logic [1:0] slot_resp_r[RD_SLOTS];
  idx_t slot_idx_r[RD_SLOTS];
  addr_t slot_addr_r[RD_SLOTS];
  logic [BEAT_W-1:0] retire_beat_r;
  logic ram_rd_pending_r;
  logic ram_rd_last_r;
  logic ram_rd_fetch_r;

  logic err_valid_r;
  err_t err_r;
  logic fetch_beat_valid_r;
  logic [AXI_DW-1:0] fetch_beat_data_r;
  logic fetch_beat_last_r;

  logic [SLOT_W:0] in_flight;
  logic slot_free;
  logic ar_free;
  logic burst_dropped;
  logic burst_free;
  logic [BEAT_W:0] piece_room;
  elems_t piece_beats;
  logic [BEAT_W-1:0] piece_end;
  beat_addr_t piece_start;
  logic row_finish;
  logic piece_close;
  logic axi_step;
  logic row_done;
  logic take_fetch;
  logic take_row;
  logic issue_axi;
  logic issue_phantom;
  logic issue_spad;
  logic alloc;
  logic [SLOT_W-1:0] alloc_slot;
  logic [SLOT_W-1:0] retire_slot;
  logic r_fire;
  logic [1:0] r_resp;
  logic beat_ready;
  logic ram_rd;
  logic retire_done;
  logic out_push;
  logic out_pop;
  logic out_empty;
  logic [$clog2(OUT_DEPTH):0] out_count;
  rbeat_t out_in;
  rbeat_t out_head;
  logic [AXI_DW-1:0] ram_rdata;

  assign in_flight = alloc_r - retire_r;
  assign slot_free = (in_flight != (SLOT_W + 1)'(RD_SLOTS));
  assign ar_free = !ar_valid_r || i_axi_arready;
  assign burst_dropped = i_abort || (i_drop_valid && age_ge(
      burst_idx_r, i_drop_idx, i_cons_idx, i_ring_mask
  ));
  assign alloc_slot = alloc_r[SLOT_W-1:0];
  assign retire_slot = retire_r[SLOT_W-1:0];

  // Take a fetch only in its second cycle of valid, from the copy registered
  // in the first, so that the request port drives nothing but registers. The
  // request is held until it is taken, so the copy matches the port.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_seen_r <= 1'b0;
    end else begin
      fetch_seen_r <= i_fetch_valid && !take_fetch;
    end
  end

  always_ff @(posedge i_clk) begin
    fetch_addr_r <= i_fetch_addr;
    fetch_idx_r  <= i_fetch_idx;
  end

  // Cut rows at 512-byte block ends
  // A joining row's first piece extends the open burst, and a marker only closes it.
  assign piece_room = (BEAT_W + 1)'(BURST_MAX) - (BEAT_W + 1)'(row_beat_r[BEAT_W-1:0]);
  assign piece_beats = (row_left_r < ELEMS_W'(piece_room)) ? row_left_r : ELEMS_W'(piece_room);
  assign piece_end = row_beat_r[BEAT_W-1:0] + BEAT_W'(piece_beats - 1'b1);
  assign piece_start = row_join_r ? open_beat_r : row_beat_r;
  assign row_finish = (piece_beats == row_left_r);
  assign piece_close = !row_finish || (piece_end == '1) || row_close_r;
  assign burst_free = !burst_valid_r || issue_axi || issue_phantom;
  assign axi_step = row_active_r && !row_spad_r &&
      ((row_marker_r || piece_close) ? burst_free : 1'b1);
  assign row_done = (axi_step && (row_marker_r || row_finish)) ||
      (issue_spad && (row_left_r == ELEMS_W'(1)));

  // Pick bursts, fetches first
  assign o_fetch_ready = !i_abort && slot_free && !ar_valid_r && fetch_seen_r;
  assign take_fetch = i_fetch_valid && o_fetch_ready;
  assign issue_spad = !take_fetch && row_active_r && row_spad_r && (!spr_valid_r || i_spr_ready);
  // A burst of a dropped descriptor takes a slot but no AR, and retires with
  // undefined data, so the realigner still gets every beat its rows expect.
  assign issue_phantom = !take_fetch && burst_valid_r && burst_dropped && slot_free;
  assign issue_axi = !take_fetch && burst_valid_r && !burst_dropped && slot_free && ar_free;
  assign alloc = take_fetch || issue_axi || issue_phantom;
  assign take_row = i_burst_valid && (!row_active_r || row_done);
  assign o_burst_pop = take_row;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_active_r <= 1'b0;
    end else if (take_row) begin
      row_active_r <= 1'b1;
    end else if (row_done) begin
      row_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_row) begin
      row_beat_r <= i_burst.beat;
      row_left_r <= i_burst.beats;
      row_idx_r <= i_burst.desc_idx;
      row_spad_r <= i_burst.spad_src;
      row_join_r <= i_burst.joins;
      row_close_r <= i_burst.close;
      row_marker_r <= i_burst.marker;
    end else if (axi_step && !row_marker_r) begin
      row_beat_r <= row_beat_r + BEAT_AW'(piece_beats);
      row_left_r <= row_left_r - piece_beats;
      row_join_r <= 1'b0;
    end else if (issue_spad) begin
      row_beat_r <= row_beat_r + 1'b1;
      row_left_r <= row_left_r - 1'b1;
    end
  end

  // Open and closed bursts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
      burst_valid_r <= 1'b0;
    end else begin
      if (axi_step) begin
        open_r <= !row_marker_r && !piece_close;
      end
      if (axi_step && (row_marker_r || piece_close)) begin
        burst_valid_r <= 1'b1;
      end else if (issue_axi || issue_phantom) begin
        burst_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (axi_step && !row_marker_r && !piece_close) begin
      open_beat_r <= piece_start;
      open_idx_r  <= row_idx_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (axi_step && !row_marker_r) begin
      open_end_r <= piece_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (axi_step && row_marker_r) begin
      burst_beat_r <= open_beat_r;
      burst_len_r  <= open_end_r - open_beat_r[BEAT_W-1:0];
      burst_idx_r  <= open_idx_r;
    end else if (axi_step && piece_close) begin
      burst_beat_r <= piece_start;
      burst_len_r  <= piece_end - piece_start[BEAT_W-1:0];
      burst_idx_r  <= row_idx_r;
    end
  end

  // Address channel register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (take_fetch || issue_axi) begin
      ar_valid_r <= 1'b1;
    end else if (i_axi_arready) begin
      ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_fetch) begin
      ar_id_r   <= alloc_slot;
      ar_addr_r <= {fetch_addr_r[AXI_AW-1:OFFSET_W], OFFSET_W'(0)};
      ar_len_r  <= FETCH_LEN;
    end else if (issue_axi) begin
      ar_id_r   <= alloc_slot;
      ar_addr_r <= {burst_beat_r, OFFSET_W'(0)};
      ar_len_r  <= 8'(burst_len_r);
    end
  end

  // Read scratchpad sources
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spr_valid_r <= 1'b0;
    end else if (issue_spad) begin
      spr_valid_r <= 1'b1;
    end else if (i_spr_ready) begin
      spr_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_spad) begin
      spr_addr_r[0] <= {row_beat_r[SPAD_AW-2:0], 1'b0};
      spr_addr_r[1] <= {row_beat_r[SPAD_AW-2:0], 1'b1};
    end
  end

  // Slot bookkeeping
  assign r_fire = i_axi_rvalid && i_axi_rst_n;
  assign r_resp = (slot_resp_r[i_axi_rid] != 2'b00) ? slot_resp_r[i_axi_rid] :
      (i_axi_rresp[1] ? i_axi_rresp : 2'b00);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r <= '0;
      retire_r <= '0;
      slot_phantom_r <= '0;
      slot_fetch_r <= '0;
      for (int s = 0; s < RD_SLOTS; s++) begin
        slot_rcvd_r[s] <= '0;
        slot_resp_r[s] <= 2'b00;
      end
    end else begin
      if (alloc) begin
        alloc_r <= alloc_r + 1'b1;
        slot_phantom_r[alloc_slot] <= issue_phantom;
        slot_fetch_r[alloc_slot] <= take_fetch;
        slot_rcvd_r[alloc_slot] <= '0;
        slot_resp_r[alloc_slot] <= 2'b00;
      end
      if (r_fire) begin
        slot_rcvd_r[i_axi_rid] <= slot_rcvd_r[i_axi_rid] + 1'b1;
        slot_resp_r[i_axi_rid] <= r_resp;
      end
      if (retire_done) begin
        retire_r <= retire_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc) begin
      slot_len_r[alloc_slot] <= take_fetch ? BEAT_W'(FETCH_LEN) : burst_len_r;
      slot_idx_r[alloc_slot] <= take_fetch ? fetch_idx_r : burst_idx_r;
      slot_addr_r[alloc_slot] <= take_fetch ? {fetch_addr_r[AXI_AW-1:OFFSET_W], OFFSET_W'(0)} :
          {burst_beat_r, OFFSET_W'(0)};
    end
  end

  // Report errors on last beats
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= r_fire && i_axi_rlast && (r_resp != 2'b00);
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_fire && i_axi_rlast) begin
      if (slot_fetch_r[i_axi_rid]) begin
        err_r.code <= r_resp[0] ? ERR_FETCH_DEC : ERR_FETCH_SLV;
      end else begin
        err_r.code <= r_resp[0] ? ERR_RD_DECERR : ERR_RD_SLVERR;
      end
      err_r.idx  <= slot_idx_r[i_axi_rid];
      err_r.addr <= slot_addr_r[i_axi_rid];
    end
  end

  // Read buffer
  pnp_ram_2p #(
      .DEPTH(RD_SLOTS * BURST_MAX),
      .WIDTH(AXI_DW)
  ) u_rbuf (
      .i_clk(i_clk),
      .i_re(ram_rd),
      .i_raddr({retire_slot, retire_beat_r}),
      .o_rdata(ram_rdata),
      .i_we(r_fire),
      .i_waddr({i_axi_rid, slot_rcvd_r[i_axi_rid][BEAT_W-1:0]}),
      .i_wdata(i_axi_rdata)
  );

  // Retire beats in issue order
  assign beat_ready = (in_flight != '0) &&
      (slot_phantom_r[retire_slot] || (slot_rcvd_r[retire_slot] > (BEAT_W + 1)'(retire_beat_r)));
  assign ram_rd = beat_ready && ((out_count + ($bits(
      out_count
  ))'(ram_rd_pending_r)) < ($bits(
      out_count
  ))'(OUT_DEPTH));
  assign retire_done = ram_rd && (retire_beat_r == slot_len_r[retire_slot]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_beat_r <= '0;
      ram_rd_pending_r <= 1'b0;
    end else begin
      ram_rd_pending_r <= ram_rd;
      if (retire_done) begin
        retire_beat_r <= '0;
      end else if (ram_rd) begin
        retire_beat_r <= retire_beat_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ram_rd) begin
      ram_rd_last_r  <= retire_done;
      ram_rd_fetch_r <= slot_fetch_r[retire_slot];
    end
  end

  assign out_push = ram_rd_pending_r;
  assign out_in.data = ram_rdata;
  assign out_in.fetch = ram_rd_fetch_r;
  assign out_in.last = ram_rd_last_r;

  pnp_fifo #(
      .WIDTH($bits(rbeat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (out_push),
      .i_data (out_in),
      .i_pop  (out_pop),
      .o_data (out_head),
      .o_empty(out_empty),
      .o_full (),
      .o_count(out_count)
  );

  // Deliver fetch and load beats
  assign out_pop = !out_empty && (out_head.fetch || i_beat_pop);
  assign o_beat_valid = !out_empty && !out_head.fetch;
  assign o_beat_data = out_head.data;

  // Fetch beats are delivered during an abort too, because the command
  // processor finishes an abort only after the last beat of its fetch
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_beat_valid_r <= 1'b0;
    end else begin
      fetch_beat_valid_r <= !out_empty && out_head.fetch;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!out_empty && out_head.fetch) begin
      fetch_beat_data_r <= out_head.data;
      fetch_beat_last_r <= out_head.last;
    end
  end

  assign o_axi_arid = ar_id_r;
  assign o_axi_araddr = ar_addr_r;
  assign o_axi_arlen = ar_len_r;
  assign o_axi_arvalid = ar_valid_r;
  assign o_axi_rready = 1'b1;
  assign o_spr_valid = spr_valid_r;
  assign o_spr_addr = spr_addr_r;
  assign o_fetch_beat_valid = fetch_beat_valid_r;
  assign o_fetch_beat_data = fetch_beat_data_r;
  assign o_fetch_beat_last = fetch_beat_last_r;
  assign o_err_valid = err_valid_r;
  assign o_err = err_r;
  assign o_idle = !row_active_r && !open_r && !burst_valid_r && (in_flight == '0) && out_empty &&
      !ar_valid_r && !spr_valid_r && !ram_rd_pending_r;

  // Check beats against slots
  logic [SLOT_W-1:0] rid_age;
  assign rid_age = SLOT_W'(i_axi_rid) - retire_slot;
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_fire |->
                   ((SLOT_W + 1)'(rid_age) < in_flight || in_flight == (SLOT_W + 1)'(RD_SLOTS))
                   && !slot_phantom_r[i_axi_rid])
  else $error("pnp_dma_rd: R beat for ARID %0h with no burst in flight", $sampled(i_axi_rid));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_fire |->
                   slot_rcvd_r[i_axi_rid] <= (BEAT_W + 1)'(slot_len_r[i_axi_rid]) &&
                   (i_axi_rlast == (slot_rcvd_r[i_axi_rid] == (BEAT_W + 1)'(slot_len_r[i_axi_rid]))))
  else $error("pnp_dma_rd: R beat count or RLAST wrong for ARID %0h", $sampled(i_axi_rid));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_fetch |-> fetch_addr_r[OFFSET_W-1:0] == '0)
  else $error("pnp_dma_rd: descriptor address not aligned to a beat");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_fetch |->
                   fetch_addr_r == i_fetch_addr && fetch_idx_r == i_fetch_idx)
  else $error("pnp_dma_rd: fetch request changed while it waited");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> slot_free)
  else $error("pnp_dma_rd: read slot reused while in flight");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_arvalid && !i_axi_arready |=>
                   o_axi_arvalid && $stable(
      o_axi_araddr
  ) && $stable(
      o_axi_arid
  ) && $stable(
      o_axi_arlen
  ))
  else $error("pnp_dma_rd: AR changed before its handshake");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_arvalid |->
                   (o_axi_araddr[PAGE_W-1:OFFSET_W] + (PAGE_W - OFFSET_W)'(o_axi_arlen)) >= o_axi_araddr[PAGE_W-1:OFFSET_W])
  else $error("pnp_dma_rd: read burst crosses 4 KiB");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire_done |->
                   !slot_phantom_r[retire_slot] -> slot_rcvd_r[retire_slot] ==
                   (BEAT_W + 1)'(slot_len_r[retire_slot]) + 1'b1)
  else $error("pnp_dma_rd: burst retired before all its beats arrived");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) axi_step && row_join_r |->
                   open_r && (row_beat_r[BEAT_AW-1:BEAT_W] == open_beat_r[BEAT_AW-1:BEAT_W]) &&
                   (row_beat_r[BEAT_W-1:0] >= open_end_r) && (row_idx_r == open_idx_r))
  else $error("pnp_dma_rd: joining row outside the open burst");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) axi_step |->
                   (row_join_r || row_marker_r) == open_r)
  else $error("pnp_dma_rd: open burst neither joined nor closed");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_active_r && row_spad_r |-> !open_r)
  else $error("pnp_dma_rd: scratchpad row while a burst is open");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_spr_valid && !i_spr_ready |=>
                   o_spr_valid && $stable(
      o_spr_addr
  ))
  else $error("pnp_dma_rd: scratchpad request changed while waiting");

endmodule

// verilator lint_on PINCONNECTEMPTY
