// AXI memory model self-test

module pnp_axi_mem_tb;

  localparam int unsigned DW = 256;
  localparam int unsigned AW = 40;
  localparam int unsigned IDW = 4;
  localparam longint unsigned BYTES = 64'(DW / 8);
  localparam longint MAX_CYCLES_DEFAULT = 200_000;

  typedef struct {
    logic [IDW-1:0] id;
    logic [DW-1:0]  data;
    logic [1:0]     resp;
    logic           last;
    longint         cycle;
  } rbeat_t;

  typedef struct {
    logic [IDW-1:0] id;
    logic [1:0]     resp;
    longint         cycle;
  } bbeat_t;

  logic              clk;
  logic              rst_n;
  logic   [ IDW-1:0] awid;
  logic   [  AW-1:0] awaddr;
  logic   [     7:0] awlen;
  logic   [     2:0] awsize;
  logic   [     1:0] awburst;
  logic              awvalid;
  logic              awready;
  logic   [  DW-1:0] wdata;
  logic   [DW/8-1:0] wstrb;
  logic              wlast;
  logic              wvalid;
  logic              wready;
  logic   [ IDW-1:0] bid;
  logic   [     1:0] bresp;
  logic              bvalid;
  logic              bready;
  logic   [ IDW-1:0] arid;
  logic   [  AW-1:0] araddr;
  logic   [     7:0] arlen;
  logic   [     2:0] arsize;
  logic   [     1:0] arburst;
  logic              arvalid;
  logic              arready;
  logic   [ IDW-1:0] rid;
  logic   [  DW-1:0] rdata;
  logic   [     1:0] rresp;
  logic              rlast;
  logic              rvalid;
  logic              rready;
  logic              rready_r;
  logic              bready_r;

  int                errors = 0;
  longint            w_beats_sent = 0;
  longint            w_bytes_sent = 0;
  longint            cycle;
  longint            max_cycles = MAX_CYCLES_DEFAULT;
  int                rready_pct = 0;
  rbeat_t            rbeats                          [$];
  bbeat_t            bbeats                          [$];
  longint            ar_cycles                       [$];
  longint            wlast_cycles                    [$];
  bit                aw_stall_seen;
  bit                w_stall_seen;
  logic              ar_done;
  logic              aw_done;
  logic              w_done;

  pnp_axi_mem #(
      .DW (DW),
      .AW (AW),
      .IDW(IDW)
  ) u_mem (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awid   (awid),
      .i_awaddr (awaddr),
      .i_awlen  (awlen),
      .i_awsize (awsize),
      .i_awburst(awburst),
      .i_awvalid(awvalid),
      .o_awready(awready),
      .i_wdata  (wdata),
      .i_wstrb  (wstrb),
      .i_wlast  (wlast),
      .i_wvalid (wvalid),
      .o_wready (wready),
      .o_bid    (bid),
      .o_bresp  (bresp),
      .o_bvalid (bvalid),
      .i_bready (bready),
      .i_arid   (arid),
      .i_araddr (araddr),
      .i_arlen  (arlen),
      .i_arsize (arsize),
      .i_arburst(arburst),
      .i_arvalid(arvalid),
      .o_arready(arready),
      .o_rid    (rid),
      .o_rdata  (rdata),
      .o_rresp  (rresp),
      .o_rlast  (rlast),
      .o_rvalid (rvalid),
      .i_rready (rready)
  );

  pnp_axi_check #(
      .DW         (DW),
      .AW         (AW),
      .IDW        (IDW),
      .CHECK_READY(1'b0),
      .UNIQUE_IDS (1'b0)
  ) u_check (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awid   (awid),
      .i_awaddr (awaddr),
      .i_awlen  (awlen),
      .i_awsize (awsize),
      .i_awburst(awburst),
      .i_awlock (1'b0),
      .i_awcache(4'b0011),
      .i_awprot (3'b000),
      .i_awvalid(awvalid),
      .i_awready(awready),
      .i_wdata  (wdata),
      .i_wstrb  (wstrb),
      .i_wlast  (wlast),
      .i_wvalid (wvalid),
      .i_wready (wready),
      .i_bid    (bid),
      .i_bresp  (bresp),
      .i_bvalid (bvalid),
      .i_bready (bready),
      .i_arid   (arid),
      .i_araddr (araddr),
      .i_arlen  (arlen),
      .i_arsize (arsize),
      .i_arburst(arburst),
      .i_arlock (1'b0),
      .i_arcache(4'b0011),
      .i_arprot (3'b000),
      .i_arvalid(arvalid),
      .i_arready(arready),
      .i_rid    (rid),
      .i_rlast  (rlast),
      .i_rvalid (rvalid),
      .i_rready (rready)
  );

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $display("TEST FAILED: watchdog expired after %0d cycles", cycle);
      $finish;
    end
  end

  // Record handshakes
  always @(posedge clk) begin
    if (rst_n && rvalid && rready) begin
      rbeats.push_back('{id: rid, data: rdata, resp: rresp, last: rlast, cycle: cycle});
    end
    if (rst_n && bvalid && bready) begin
      bbeats.push_back('{id: bid, resp: bresp, cycle: cycle});
    end
    ar_done <= rst_n && arvalid && arready;
    aw_done <= rst_n && awvalid && awready;
    w_done  <= rst_n && wvalid && wready;
    if (rst_n && arvalid && arready) ar_cycles.push_back(cycle);
    if (rst_n && wvalid && wready && wlast) wlast_cycles.push_back(cycle);
    if (rst_n && wvalid && wready) begin
      w_beats_sent <= w_beats_sent + 1;
      w_bytes_sent <= w_bytes_sent + longint'($countones(wstrb));
    end
    if (rst_n && awvalid && !awready) aw_stall_seen <= 1'b1;
    if (rst_n && wvalid && !wready) w_stall_seen <= 1'b1;
  end

  // Random response readiness
  always @(posedge clk) begin
    if (!rst_n) begin
      rready_r <= 1'b0;
      bready_r <= 1'b0;
    end else begin
      rready_r <= ($urandom % 100) >= rready_pct;
      bready_r <= ($urandom % 100) >= rready_pct;
    end
  end

  assign rready = rready_r && rst_n;
  assign bready = bready_r && rst_n;

  function automatic void fail(string what);
    errors++;
    $display("CHECK FAILED at cycle %0d: %s", cycle, what);
  endfunction

  // Pattern byte of an address
  function automatic byte unsigned pattern(longint unsigned addr, int salt);
    return byte'(addr * 7 + (addr >> 8) * 13 + longint'(salt));
  endfunction

  // Drive tasks run one time unit after the clock edge and return there
  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  task automatic ar_send(logic [IDW-1:0] id, longint unsigned addr, int len);
    if (addr >> AW != 0 || len > 255)
      fail($sformatf("AR address %h or length %0d out of range", addr, len));
    arid = id;
    araddr = AW'(addr);
    arlen = 8'(len);
    arsize = 3'd5;
    arburst = 2'b01;
    arvalid = 1'b1;
    do next_cycle(); while (!ar_done);
    arvalid = 1'b0;
  endtask

  // One write burst of pattern data, strobes trimmed to [lo, hi)
  task automatic write_burst(logic [IDW-1:0] id, longint unsigned addr, int len, int salt,
                             longint unsigned lo, longint unsigned hi);
    longint unsigned base;
    awid = id;
    awaddr = AW'(addr);
    awlen = 8'(len);
    awsize = 3'd5;
    awburst = 2'b01;
    awvalid = 1'b1;
    do next_cycle(); while (!aw_done);
    awvalid = 1'b0;
    for (int beat = 0; beat <= len; beat++) begin
      base = (addr & ~(BYTES - 1)) + longint'(beat) * BYTES;
      for (int b = 0; b < int'(BYTES); b++) begin
        wdata[b*8+:8] = pattern(base + longint'(b), salt);
        wstrb[b] = (base + longint'(b) >= lo) && (base + longint'(b) < hi);
      end
      wlast  = (beat == len);
      wvalid = 1'b1;
      do next_cycle(); while (!w_done);
      wvalid = 1'b0;
    end
  endtask

  task automatic wait_quiet(int cycles);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  // Check one read burst's beats against the memory image
  function automatic void check_read_data(rbeat_t beats[$], longint unsigned addr, int salt,
                                          logic [1:0] resp, string tag, int burst_beats = 0);
    logic [DW-1:0] expect_data;
    for (int beat = 0; beat < beats.size(); beat++) begin
      for (int b = 0; b < int'(BYTES); b++) begin
        expect_data[b*8+:8] = pattern(addr + longint'(beat) * BYTES + longint'(b), salt);
      end
      if (resp == 2'b00 && beats[beat].data !== expect_data) begin
        fail($sformatf("%s beat %0d data %h, expected %h", tag, beat, beats[beat].data, expect_data
             ));
      end
      if (beats[beat].resp !== resp) begin
        fail($sformatf("%s beat %0d resp %0d, expected %0d", tag, beat, beats[beat].resp, resp));
      end
      if (beats[beat].last !== (burst_beats == 0 ? beat == beats.size() - 1 :
                                beat % burst_beats == burst_beats - 1)) begin
        fail($sformatf("%s beat %0d RLAST %0b", tag, beat, beats[beat].last));
      end
    end
  endfunction

  // Gather the beats of one ID from the record
  function automatic void beats_of(logic [IDW-1:0] id, int from, output rbeat_t picked[$]);
    picked.delete();
    for (int i = from; i < rbeats.size(); i++) begin
      if (rbeats[i].id == id) picked.push_back(rbeats[i]);
    end
  endfunction

  // Wait for read beats or write responses, up to a limit
  task automatic wait_beats(int n, int limit);
    for (int waited = 0; rbeats.size() < n && waited < limit; waited++) next_cycle();
    if (rbeats.size() < n) fail($sformatf("%0d read beats seen, %0d expected", rbeats.size(), n));
  endtask

  task automatic wait_bresps(int n, int limit);
    for (int waited = 0; bbeats.size() < n && waited < limit; waited++) next_cycle();
    if (bbeats.size() < n) fail($sformatf("%0d write responses, %0d expected", bbeats.size(), n));
  endtask

  // Fill [addr, addr + bytes) with pattern data through the back door
  function automatic void fill(longint unsigned addr, longint unsigned bytes, int salt);
    for (longint unsigned b = 0; b < bytes; b++)
    u_mem.write_byte(addr + b, pattern(addr + b, salt));
  endfunction

  // Latency and data of single bursts
  task automatic test_latency();
    rbeat_t picked[$];
    int base;
    $display("latency: read and write latency, strobes, back-door access");
    u_mem.configure(12, 7, 0, 1'b0, 1'b0, 11);
    rready_pct = 0;
    fill(64'h1000, 4 * BYTES, 3);
    if (u_mem.read_byte(64'h7777_0000) != 0) fail("unwritten byte does not read 0");
    base = rbeats.size();
    ar_send(4'h3, 64'h1000, 3);
    wait_beats(base + 4, 100);
    beats_of(4'h3, base, picked);
    check_read_data(picked, 64'h1000, 3, 2'b00, "latency read");
    if (picked.size() > 0 && picked[0].cycle - ar_cycles[$] != 12) begin
      fail($sformatf("first R beat %0d cycles after AR, expected 12", picked[0].cycle - ar_cycles[$]
           ));
    end
    for (int i = 1; i < picked.size(); i++) begin
      if (picked[i].cycle != picked[i-1].cycle + 1) fail("read beats not back to back");
    end

    // Partial strobes on the first and last beat
    u_mem.clear_write_counts();
    base = bbeats.size();
    write_burst(4'h5, 64'h2000, 2, 9, 64'h2000 + 5, 64'h2000 + 2 * BYTES + 17);
    wait_bresps(base + 1, 100);
    if (bbeats.size() > base) begin
      if (bbeats[base].id != 4'h5 || bbeats[base].resp != 2'b00) fail("write response wrong");
      if (bbeats[base].cycle - wlast_cycles[$] != 7) begin
        fail($sformatf("B %0d cycles after WLAST, expected 7", bbeats[base].cycle - wlast_cycles[$]
             ));
      end
    end
    for (longint unsigned a = 64'h2000; a < 64'h2000 + 3 * BYTES; a++) begin
      bit inside_box;
      inside_box = a >= 64'h2000 + 5 && a < 64'h2000 + 2 * BYTES + 17;
      if (inside_box && u_mem.read_byte(a) != pattern(a, 9)) begin
        fail($sformatf("byte %h holds %h after write", a, u_mem.read_byte(a)));
      end
      if (!inside_box && u_mem.read_byte(a) != 0) fail($sformatf("unstrobed byte %h written", a));
      if (u_mem.write_count(a) != (inside_box ? 1 : 0)) begin
        fail($sformatf("write count of %h is %0d", a, u_mem.write_count(a)));
      end
    end

    // Count a second write of the same bytes
    base = bbeats.size();
    write_burst(4'h5, 64'h2000, 0, 9, 64'h2000 + 5, 64'h2000 + 9);
    wait_bresps(base + 1, 100);
    for (longint unsigned a = 64'h2000; a < 64'h2000 + 12; a++) begin
      int expect_count;
      expect_count = (a >= 64'h2000 + 5) ? ((a < 64'h2000 + 9) ? 2 : 1) : 0;
      if (u_mem.write_count(a) != expect_count) begin
        fail($sformatf(
             "write count of %h is %0d after a rewrite, expected %0d",
             a,
             u_mem.write_count(
                 a
             ),
             expect_count
             ));
      end
    end
  endtask

  // In-order, reordered and interleaved read completion
  task automatic test_order(bit reorder, bit interleave, int ready_pct, int seed);
    rbeat_t picked[$];
    int base;
    int order[$];
    bit out_of_order;
    bit interleaved;
    $display("order: reorder %0b interleave %0b ready_pct %0d", reorder, interleave, ready_pct);
    u_mem.configure(20, 3, ready_pct, reorder, interleave, seed);
    rready_pct = ready_pct;
    for (int id = 0; id < 16; id++) fill(64'h10_0000 + id * 16 * BYTES, 16 * BYTES, id);
    base = rbeats.size();
    for (int id = 0; id < 16; id++) begin
      ar_send(IDW'(id), 64'h10_0000 + longint'(id) * 16 * BYTES, id % 4 * 5);
    end
    wait_beats(base + 4 * (1 + 6 + 11 + 16), 4000);
    wait_quiet(50);
    for (int id = 0; id < 16; id++) begin
      beats_of(IDW'(id), base, picked);
      if (picked.size() != id % 4 * 5 + 1) begin
        fail($sformatf("ID %0d returned %0d beats", id, picked.size()));
      end else begin
        check_read_data(picked, 64'h10_0000 + id * 16 * BYTES, id, 2'b00, $sformatf("ID %0d", id));
      end
    end

    // Derive completion order and interleaving from the record
    out_of_order = 1'b0;
    interleaved  = 1'b0;
    for (int i = base; i < rbeats.size(); i++) begin
      if (rbeats[i].last) order.push_back(int'(rbeats[i].id));
      if (i > base && !rbeats[i-1].last && rbeats[i-1].id != rbeats[i].id) interleaved = 1'b1;
    end
    for (int i = 1; i < order.size(); i++) begin
      if (order[i] < order[i-1]) out_of_order = 1'b1;
    end
    if (out_of_order != reorder) begin
      fail($sformatf(
           "bursts completed %0s order with reorder %0b", out_of_order ? "out of" : "in", reorder));
    end
    if (interleaved != interleave) begin
      fail(
          $sformatf(
          "beats %0s interleaved with interleave %0b", interleaved ? "were" : "were not", interleave
          ));
    end
  endtask

  // Several bursts on one ID keep their order
  task automatic test_same_id();
    rbeat_t picked[$];
    int base;
    $display("same ID: bursts of one ID return in order under reordering");
    u_mem.configure(15, 3, 30, 1'b1, 1'b1, 5);
    rready_pct = 30;
    fill(64'h20_0000, 64 * BYTES, 21);
    base = rbeats.size();
    for (int n = 0; n < 8; n++) begin
      ar_send(4'h7, 64'h20_0000 + n * 4 * BYTES, 3);
      ar_send(IDW'(n + 8), 64'h30_0000, 1);
    end
    wait_beats(base + 8 * 4 + 8 * 2, 4000);
    beats_of(4'h7, base, picked);
    if (picked.size() != 32) fail($sformatf("ID 7 returned %0d beats", picked.size()));
    else check_read_data(picked, 64'h20_0000, 21, 2'b00, "ID 7 sequence", 4);
  endtask

  // Injected SLVERR and DECERR
  task automatic test_errors();
    rbeat_t picked[$];
    int base;
    int bbase;
    $display("errors: range and count injection on reads and writes");
    u_mem.configure(6, 4, 0, 1'b0, 1'b0, 17);
    rready_pct = 0;
    fill(64'h4000, 8 * BYTES, 33);
    u_mem.inject_range(64'h4000 + 2 * BYTES + 1, 64'h4000 + 2 * BYTES + 2, 1'b0, 1'b0);
    base = rbeats.size();
    ar_send(4'h1, 64'h4000, 1);
    ar_send(4'h2, 64'h4000 + 2 * BYTES, 1);
    ar_send(4'h3, 64'h4000 + 3 * BYTES, 0);
    wait_beats(base + 5, 200);
    beats_of(4'h1, base, picked);
    check_read_data(picked, 64'h4000, 33, 2'b00, "read before the range");
    beats_of(4'h2, base, picked);
    if (picked.size() != 2) fail("erroring read burst did not return all its beats");
    check_read_data(picked, 64'h4000 + 2 * BYTES, 33, 2'b10, "read in the range");
    beats_of(4'h3, base, picked);
    check_read_data(picked, 64'h4000 + 3 * BYTES, 33, 2'b00, "read after the range");
    u_mem.clear_injections();

    // Second write burst after the call answers DECERR and writes nothing
    u_mem.clear_write_counts();
    u_mem.inject_count(1'b1, 2, 1'b1);
    u_mem.inject_count(1'b0, 1, 1'b1);
    bbase = bbeats.size();
    write_burst(4'h0, 64'h5000, 0, 1, 0, 64'hffff_ffff_ffff);
    write_burst(4'h1, 64'h5000 + BYTES, 1, 2, 0, 64'hffff_ffff_ffff);
    write_burst(4'h2, 64'h5000 + 3 * BYTES, 0, 3, 0, 64'hffff_ffff_ffff);
    wait_bresps(bbase + 3, 200);
    if (bbeats.size() >= bbase + 3) begin
      if (bbeats[bbase].resp != 2'b00 || bbeats[bbase+1].resp != 2'b11 ||
          bbeats[bbase+2].resp != 2'b00) begin
        fail($sformatf(
             "write responses %0d %0d %0d, expected 0 3 0",
             bbeats[bbase].resp,
             bbeats[bbase+1].resp,
             bbeats[bbase+2].resp
             ));
      end
    end
    if (u_mem.read_byte(64'h5000 + BYTES) != 0 || u_mem.write_count(64'h5000 + BYTES) != 0) begin
      fail("erroring write burst wrote memory");
    end
    if (u_mem.read_byte(64'h5000 + 3 * BYTES) != pattern(64'h5000 + 3 * BYTES, 3)) begin
      fail("write after the erroring burst is missing");
    end
    base = rbeats.size();
    ar_send(4'h9, 64'h4000, 0);
    ar_send(4'ha, 64'h4000, 0);
    wait_beats(base + 2, 200);
    if (rbeats[base].resp != 2'b11 || rbeats[base+1].resp != 2'b00) begin
      fail("read count injection did not hit exactly the first read");
    end
    u_mem.clear_injections();
  endtask

  // Back pressure on every channel
  task automatic test_backpressure();
    rbeat_t picked[$];
    int base;
    int bbase;
    $display("backpressure: 50%% ready and valid gaps, writes then reads");
    u_mem.configure(3, 2, 50, 1'b1, 1'b1, 99);
    rready_pct = 50;
    u_mem.clear_write_counts();
    bbase = bbeats.size();
    for (int n = 0; n < 6; n++) begin
      write_burst(IDW'(n), 64'h8000 + longint'(n) * 16 * BYTES, 15, 40 + n, 0, 64'hffff_ffff_ffff);
    end
    wait_bresps(bbase + 6, 2000);
    base = rbeats.size();
    for (int n = 0; n < 6; n++) ar_send(IDW'(n), 64'h8000 + longint'(n) * 16 * BYTES, 15);
    wait_beats(base + 96, 4000);
    for (int n = 0; n < 6; n++) begin
      beats_of(IDW'(n), base, picked);
      check_read_data(picked, 64'h8000 + n * 16 * BYTES, 40 + n, 2'b00, $sformatf("ID %0d", n));
    end
    if (!aw_stall_seen || !w_stall_seen) begin
      fail("no AW or W stall seen at 50% back pressure");
    end
  endtask

  // Reset drops transactions and keeps contents and settings
  task automatic test_reset();
    int base;
    bit quiet;
    longint unsigned addr;
    longint unsigned last;
    longint unsigned walked;
    $display("reset: mid-burst reset, then a read in the first cycle after it");
    u_mem.configure(9, 2, 0, 1'b0, 1'b0, 7);
    rready_pct = 0;
    fill(64'hA000, 16 * BYTES, 55);
    base = rbeats.size();
    ar_send(4'h4, 64'hA000, 15);
    wait_beats(base + 3, 100);
    rst_n = 1'b0;
    quiet = 1'b1;
    repeat (5) begin
      @(posedge clk);
      if (arready || awready || wready || rvalid || bvalid) quiet = 1'b0;
    end
    if (!quiet) fail("a ready or valid is high in reset");
    #1;
    rst_n = 1'b1;
    base  = rbeats.size();
    ar_send(4'h6, 64'hA000 + 4 * BYTES, 1);
    wait_beats(base + 2, 100);
    wait_quiet(30);
    if (rbeats.size() != base + 2) fail("beats of the burst dropped by reset still arrived");
    if (rbeats.size() >= base + 2) begin
      if (rbeats[base].id != 4'h6) fail("first beat after reset is not the new burst");
      if (rbeats[base].cycle - ar_cycles[$] != 9) fail("latency setting lost across reset");
      if (rbeats[base].data[7:0] != pattern(64'hA000 + 4 * BYTES, 55)) begin
        fail("memory contents lost across reset");
      end
    end

    // Walk the written bytes
    walked = 0;
    if (u_mem.written_first(addr)) begin
      do begin
        if (walked != 0 && addr <= last) fail("written bytes not walked in address order");
        if (u_mem.write_count(addr) == 0) fail($sformatf("walk visits unwritten byte %h", addr));
        last = addr;
        walked++;
      end while (u_mem.written_next(
          addr
      ));
    end
    if (walked != 6 * 16 * BYTES) fail($sformatf("%0d written bytes walked", walked));
  endtask

  // Compare a model counter with the handshakes seen
  function automatic void compare_count(longint counted, longint recorded, string what,
                                        string recorded_what);
    if (counted != recorded)
      fail($sformatf("%0d %s counted, %0d %s", counted, what, recorded, recorded_what));
  endfunction

  function automatic void check_traffic_counts();
    $display("counts: bursts, beats and strobed bytes of the whole run");
    compare_count(u_mem.bursts_seen(1'b0), longint'(ar_cycles.size()), "read bursts",
                  "AR handshakes");
    compare_count(u_mem.beats_seen(1'b0), longint'(rbeats.size()), "read beats", "R handshakes");
    compare_count(u_mem.beats_seen(1'b1), w_beats_sent, "write beats", "W handshakes");
    compare_count(u_mem.write_bytes_strobed(), w_bytes_sent, "strobed bytes", "sent");
  endfunction

  initial begin
    rst_n = 1'b0;
    arvalid = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arid = '0;
    araddr = '0;
    arlen = '0;
    arsize = '0;
    arburst = '0;
    awid = '0;
    awaddr = '0;
    awlen = '0;
    awsize = '0;
    awburst = '0;
    wdata = '0;
    wstrb = '0;
    wlast = 1'b0;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    test_latency();
    test_order(1'b0, 1'b0, 0, 3);
    test_order(1'b1, 1'b0, 0, 4);
    test_order(1'b1, 1'b1, 0, 5);
    test_order(1'b0, 1'b1, 20, 6);
    test_same_id();
    test_errors();
    test_backpressure();
    test_reset();
    wait_quiet(10);
    check_traffic_counts();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d checks failed", errors);
    $finish;
  end

endmodule
