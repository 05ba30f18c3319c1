// AXI4 master protocol checker

module pnp_axi_check #(
    parameter int unsigned DW          = 256,
    parameter int unsigned AW          = 40,
    parameter int unsigned IDW         = 4,
    parameter int unsigned RD_MAX      = 16,
    parameter int unsigned WR_MAX      = 8,
    parameter int unsigned LEN_MAX     = 16,
    parameter int unsigned SIZE        = 5,
    parameter bit          CHECK_READY = 1'b1,
    parameter bit          CHECK_ATTR  = 1'b1,
    parameter bit          UNIQUE_IDS  = 1'b1
) (
    input logic            i_clk,
    input logic            i_rst_n,
    input logic [ IDW-1:0] i_awid,
    input logic [  AW-1:0] i_awaddr,
    input logic [     7:0] i_awlen,
    input logic [     2:0] i_awsize,
    input logic [     1:0] i_awburst,
    input logic            i_awlock,
    input logic [     3:0] i_awcache,
    input logic [     2:0] i_awprot,
    input logic            i_awvalid,
    input logic            i_awready,
    input logic [  DW-1:0] i_wdata,
    input logic [DW/8-1:0] i_wstrb,
    input logic            i_wlast,
    input logic            i_wvalid,
    input logic            i_wready,
    input logic [ IDW-1:0] i_bid,
    input logic [     1:0] i_bresp,
    input logic            i_bvalid,
    input logic            i_bready,
    input logic [ IDW-1:0] i_arid,
    input logic [  AW-1:0] i_araddr,
    input logic [     7:0] i_arlen,
    input logic [     2:0] i_arsize,
    input logic [     1:0] i_arburst,
    input logic            i_arlock,
    input logic [     3:0] i_arcache,
    input logic [     2:0] i_arprot,
    input logic            i_arvalid,
    input logic            i_arready,
    input logic [ IDW-1:0] i_rid,
    input logic            i_rlast,
    input logic            i_rvalid,
    input logic            i_rready
);

  localparam int unsigned IDS = 1 << IDW;
  localparam int unsigned PAGE = 4096;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MODIFIABLE = 4'b0011;

  int unsigned failures = 0;

  // Handshakes
  logic ar_fire;
  logic aw_fire;
  logic w_fire;
  logic r_fire;
  logic b_fire;

  assign ar_fire = i_arvalid && i_arready;
  assign aw_fire = i_awvalid && i_awready;
  assign w_fire  = i_wvalid && i_wready;
  assign r_fire  = i_rvalid && i_rready;
  assign b_fire  = i_bvalid && i_bready;

  // Bytes past the start page offset
  logic [12:0] ar_end;
  logic [12:0] aw_end;

  assign ar_end = 13'(i_araddr[11:0]) + ((13'(i_arlen) + 13'd1) << SIZE);
  assign aw_end = 13'(i_awaddr[11:0]) + ((13'(i_awlen) + 13'd1) << SIZE);

  // Outstanding bursts by ID
  int unsigned rd_busy_r  [IDS];
  int unsigned wr_busy_r  [IDS];
  int unsigned rd_count_r;
  int unsigned wr_count_r;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int id = 0; id < IDS; id++) begin
        rd_busy_r[id] <= 0;
        wr_busy_r[id] <= 0;
      end
      rd_count_r <= 0;
      wr_count_r <= 0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        rd_busy_r[id] <= rd_busy_r[id] + ((ar_fire && 32'(i_arid) == id) ? 1 : 0) -
            ((r_fire && i_rlast && 32'(i_rid) == id) ? 1 : 0);
        wr_busy_r[id] <= wr_busy_r[id] + ((aw_fire && 32'(i_awid) == id) ? 1 : 0) -
            ((b_fire && 32'(i_bid) == id) ? 1 : 0);
      end
      rd_count_r <= rd_count_r + (ar_fire ? 1 : 0) - ((r_fire && i_rlast) ? 1 : 0);
      wr_count_r <= wr_count_r + (aw_fire ? 1 : 0) - (b_fire ? 1 : 0);
    end
  end

  // Write data order: beats follow accepted addresses
  int unsigned aw_len_q[$];
  int unsigned w_beat;
  logic w_open_r;
  logic [7:0] w_len_r;
  logic [7:0] w_beat_r;

  // The address queue is read back in the same edge, so it is updated in place
  /* verilator lint_off BLKSEQ */
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_len_q.delete();
      w_beat = 0;
    end else begin
      if (w_fire && aw_len_q.size() != 0) begin
        if (w_beat >= aw_len_q[0]) begin
          void'(aw_len_q.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      if (aw_fire) aw_len_q.push_back(32'(i_awlen));
    end
    w_open_r <= i_rst_n && aw_len_q.size() != 0;
    w_len_r  <= (aw_len_q.size() != 0) ? 8'(aw_len_q[0]) : 8'd0;
    w_beat_r <= 8'(w_beat);
  end
  /* verilator lint_on BLKSEQ */

  // Valid held and payload stable until the handshake
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arvalid && !i_arready |=> i_arvalid &&
      $stable(
      {i_arid, i_araddr, i_arlen, i_arsize, i_arburst, i_arlock, i_arcache, i_arprot}
  ))
  else begin
    failures++;
    $error("pnp_axi_check: AR valid dropped or payload changed before ARREADY");
  end

  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid && !i_awready |=> i_awvalid &&
      $stable(
      {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst, i_awlock, i_awcache, i_awprot}
  ))
  else begin
    failures++;
    $error("pnp_axi_check: AW valid dropped or payload changed before AWREADY");
  end

  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wvalid && !i_wready |=> i_wvalid && $stable(
      {i_wdata, i_wstrb, i_wlast}
  ))
  else begin
    failures++;
    $error("pnp_axi_check: W valid dropped or payload changed before WREADY");
  end

  // Burst shape
  a_ar_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arvalid |-> i_arburst == BURST_INCR && i_arsize == 3'(SIZE) && 32'(i_arlen) < LEN_MAX &&
      i_araddr[SIZE-1:0] == '0 && 32'(ar_end) <= PAGE)
  else begin
    failures++;
    $error(
        "pnp_axi_check: AR burst %0d size %0d len %0d address %h breaks INCR, size, length, alignment or 4 KiB rule",
        $sampled(i_arburst), $sampled(i_arsize), $sampled(i_arlen), $sampled(i_araddr));
  end

  a_aw_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid |-> i_awburst == BURST_INCR && i_awsize == 3'(SIZE) && 32'(i_awlen) < LEN_MAX &&
      i_awaddr[SIZE-1:0] == '0 && 32'(aw_end) <= PAGE)
  else begin
    failures++;
    $error(
        "pnp_axi_check: AW burst %0d size %0d len %0d address %h breaks INCR, size, length, alignment or 4 KiB rule",
        $sampled(i_awburst), $sampled(i_awsize), $sampled(i_awlen), $sampled(i_awaddr));
  end

  // Fixed attributes
  a_ar_attr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !CHECK_ATTR)
    i_arvalid |-> i_arcache == CACHE_MODIFIABLE && i_arprot == 3'b000 && !i_arlock)
  else begin
    failures++;
    $error("pnp_axi_check: AR cache %b prot %b lock %b", $sampled(i_arcache), $sampled(i_arprot),
           $sampled(i_arlock));
  end

  a_aw_attr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !CHECK_ATTR)
    i_awvalid |-> i_awcache == CACHE_MODIFIABLE && i_awprot == 3'b000 && !i_awlock)
  else begin
    failures++;
    $error("pnp_axi_check: AW cache %b prot %b lock %b", $sampled(i_awcache), $sampled(i_awprot),
           $sampled(i_awlock));
  end

  // Write data after its address, last on the right beat
  a_w_after_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wvalid |-> w_open_r)
  else begin
    failures++;
    $error("pnp_axi_check: W beat presented before its AW handshake");
  end

  a_wlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wvalid && w_open_r |-> i_wlast == (w_beat_r == w_len_r))
  else begin
    failures++;
    $error("pnp_axi_check: WLAST %0b on beat %0d of a %0d-beat burst", $sampled(i_wlast),
           $sampled(w_beat_r), $sampled(w_len_r) + 1);
  end

  // ID reuse and bursts in flight
  a_arid_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !UNIQUE_IDS)
    ar_fire |-> rd_busy_r[i_arid] == 0)
  else begin
    failures++;
    $error("pnp_axi_check: ARID %0h reused while its burst is outstanding", $sampled(i_arid));
  end

  a_awid_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !UNIQUE_IDS)
    aw_fire |-> wr_busy_r[i_awid] == 0)
  else begin
    failures++;
    $error("pnp_axi_check: AWID %0h reused while its burst is outstanding", $sampled(i_awid));
  end

  a_awid_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_awvalid |-> 32'(i_awid) < WR_MAX)
  else begin
    failures++;
    $error("pnp_axi_check: AWID %0h beyond the %0d write slots", $sampled(i_awid), WR_MAX);
  end

  a_rd_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_fire |-> rd_count_r < RD_MAX)
  else begin
    failures++;
    $error("pnp_axi_check: more than %0d reads outstanding", RD_MAX);
  end

  a_wr_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_fire |-> wr_count_r < WR_MAX)
  else begin
    failures++;
    $error("pnp_axi_check: more than %0d writes outstanding", WR_MAX);
  end

  // Responses only for bursts in flight
  a_rid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rvalid |-> rd_busy_r[i_rid] != 0)
  else begin
    failures++;
    $error("pnp_axi_check: R beat for ARID %0h with no burst outstanding", $sampled(i_rid));
  end

  a_bid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid |-> wr_busy_r[i_bid] != 0)
  else begin
    failures++;
    $error("pnp_axi_check: B response for AWID %0h with no burst outstanding", $sampled(i_bid));
  end

  // Reset and ready levels
  a_reset_quiet :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !i_arvalid && !i_awvalid && !i_wvalid && !i_rready && !i_bready)
  else begin
    failures++;
    $error("pnp_axi_check: valid or ready high while in reset");
  end

  a_ready_high :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !CHECK_READY) i_rready && i_bready)
  else begin
    failures++;
    $error("pnp_axi_check: RREADY or BREADY low outside reset");
  end

  a_resp_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_bvalid |-> !$isunknown(
      i_bresp
  )) and(i_rvalid |-> !$isunknown(
      {i_rid, i_rlast}
  )))
  else begin
    failures++;
    $error("pnp_axi_check: response of the slave is unknown");
  end

  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_arvalid, i_awvalid, i_wvalid, i_rready, i_bready}
  ))
  else begin
    failures++;
    $error("pnp_axi_check: a valid or ready of the master is unknown");
  end

endmodule
