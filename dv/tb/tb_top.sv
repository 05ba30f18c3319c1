// Polder-NPU top-level testbench

module tb_top;
  import pnp_pkg::*;

  localparam longint MAX_CYCLES_DEFAULT = 5_000_000;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned REPORT_LIMIT = 40;
  localparam int unsigned GAP_REPORT_LIMIT = 200;
  localparam int unsigned DRIVE_DELAY = 1;

  // White space by code, because not every simulator takes every escape
  localparam byte TAB = 8'd9;
  localparam byte NEWLINE = 8'd10;
  localparam byte RETURN = 8'd13;

  // Clock, resets and cycle count
  logic clk;
  logic rst_n;
  logic mem_rst_n;
  longint cycle;
  longint max_cycles;

  // APB
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [APB_AW-1:0] apb_paddr;
  logic [APB_DW-1:0] apb_pwdata;
  logic [APB_DW/8-1:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic [APB_DW-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;

  // AXI
  logic [AXI_IDW-1:0] axi_awid;
  addr_t axi_awaddr;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic axi_awlock;
  logic [3:0] axi_awcache;
  logic [2:0] axi_awprot;
  logic axi_awvalid;
  logic axi_awready;
  logic [AXI_DW-1:0] axi_wdata;
  logic [AXI_SW-1:0] axi_wstrb;
  logic axi_wlast;
  logic axi_wvalid;
  logic axi_wready;
  logic [AXI_IDW-1:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_bvalid;
  logic axi_bready;
  logic [AXI_IDW-1:0] axi_arid;
  addr_t axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic axi_arlock;
  logic [3:0] axi_arcache;
  logic [2:0] axi_arprot;
  logic axi_arvalid;
  logic axi_arready;
  logic [AXI_IDW-1:0] axi_rid;
  logic [AXI_DW-1:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic axi_rvalid;
  logic axi_rready;

  // Interrupts
  logic irq_done;
  logic irq_error;

  // MAC array activity
  longint mac_first;
  longint mac_last;
  longint mac_busy_cycles;
  longint mac_gap_floor;
  int unsigned mac_gaps_shown;

  // Busy span of each layer, cut at the model's tile-step count of each layer
  longint mac_layer_steps[$];
  longint mac_layer_first[$];
  longint mac_layer_last[$];
  longint mac_layer_base;
  int unsigned mac_layer;

  // Results
  int unsigned errors;
  string case_dir;
  bit script_ended;
  // Read only by the bound ownership monitor
  /* verilator lint_off UNUSEDSIGNAL */
  bit own_mon_enable;
  /* verilator lint_on UNUSEDSIGNAL */

  pnp_top u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_apb_psel   (apb_psel),
      .i_apb_penable(apb_penable),
      .i_apb_pwrite (apb_pwrite),
      .i_apb_paddr  (apb_paddr),
      .i_apb_pwdata (apb_pwdata),
      .i_apb_pstrb  (apb_pstrb),
      .i_apb_pprot  (apb_pprot),
      .o_apb_prdata (apb_prdata),
      .o_apb_pready (apb_pready),
      .o_apb_pslverr(apb_pslverr),
      .o_axi_awid   (axi_awid),
      .o_axi_awaddr (axi_awaddr),
      .o_axi_awlen  (axi_awlen),
      .o_axi_awsize (axi_awsize),
      .o_axi_awburst(axi_awburst),
      .o_axi_awlock (axi_awlock),
      .o_axi_awcache(axi_awcache),
      .o_axi_awprot (axi_awprot),
      .o_axi_awvalid(axi_awvalid),
      .i_axi_awready(axi_awready),
      .o_axi_wdata  (axi_wdata),
      .o_axi_wstrb  (axi_wstrb),
      .o_axi_wlast  (axi_wlast),
      .o_axi_wvalid (axi_wvalid),
      .i_axi_wready (axi_wready),
      .i_axi_bid    (axi_bid),
      .i_axi_bresp  (axi_bresp),
      .i_axi_bvalid (axi_bvalid),
      .o_axi_bready (axi_bready),
      .o_axi_arid   (axi_arid),
      .o_axi_araddr (axi_araddr),
      .o_axi_arlen  (axi_arlen),
      .o_axi_arsize (axi_arsize),
      .o_axi_arburst(axi_arburst),
      .o_axi_arlock (axi_arlock),
      .o_axi_arcache(axi_arcache),
      .o_axi_arprot (axi_arprot),
      .o_axi_arvalid(axi_arvalid),
      .i_axi_arready(axi_arready),
      .i_axi_rid    (axi_rid),
      .i_axi_rdata  (axi_rdata),
      .i_axi_rresp  (axi_rresp),
      .i_axi_rlast  (axi_rlast),
      .i_axi_rvalid (axi_rvalid),
      .o_axi_rready (axi_rready),
      .o_irq_done   (irq_done),
      .o_irq_error  (irq_error)
  );

  pnp_axi_mem #(
      .DW (AXI_DW),
      .AW (AXI_AW),
      .IDW(AXI_IDW)
  ) u_mem (
      .i_clk    (clk),
      .i_rst_n  (mem_rst_n),
      .i_awid   (axi_awid),
      .i_awaddr (axi_awaddr),
      .i_awlen  (axi_awlen),
      .i_awsize (axi_awsize),
      .i_awburst(axi_awburst),
      .i_awvalid(axi_awvalid),
      .o_awready(axi_awready),
      .i_wdata  (axi_wdata),
      .i_wstrb  (axi_wstrb),
      .i_wlast  (axi_wlast),
      .i_wvalid (axi_wvalid),
      .o_wready (axi_wready),
      .o_bid    (axi_bid),
      .o_bresp  (axi_bresp),
      .o_bvalid (axi_bvalid),
      .i_bready (axi_bready),
      .i_arid   (axi_arid),
      .i_araddr (axi_araddr),
      .i_arlen  (axi_arlen),
      .i_arsize (axi_arsize),
      .i_arburst(axi_arburst),
      .i_arvalid(axi_arvalid),
      .o_arready(axi_arready),
      .o_rid    (axi_rid),
      .o_rdata  (axi_rdata),
      .o_rresp  (axi_rresp),
      .o_rlast  (axi_rlast),
      .o_rvalid (axi_rvalid),
      .i_rready (axi_rready)
  );

  pnp_axi_check #(
      .DW     (AXI_DW),
      .AW     (AXI_AW),
      .IDW    (AXI_IDW),
      .RD_MAX (RD_SLOTS),
      .WR_MAX (WR_SLOTS),
      .LEN_MAX(BURST_MAX)
  ) u_check (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awid   (axi_awid),
      .i_awaddr (axi_awaddr),
      .i_awlen  (axi_awlen),
      .i_awsize (axi_awsize),
      .i_awburst(axi_awburst),
      .i_awlock (axi_awlock),
      .i_awcache(axi_awcache),
      .i_awprot (axi_awprot),
      .i_awvalid(axi_awvalid),
      .i_awready(axi_awready),
      .i_wdata  (axi_wdata),
      .i_wstrb  (axi_wstrb),
      .i_wlast  (axi_wlast),
      .i_wvalid (axi_wvalid),
      .i_wready (axi_wready),
      .i_bid    (axi_bid),
      .i_bresp  (axi_bresp),
      .i_bvalid (axi_bvalid),
      .i_bready (axi_bready),
      .i_arid   (axi_arid),
      .i_araddr (axi_araddr),
      .i_arlen  (axi_arlen),
      .i_arsize (axi_arsize),
      .i_arburst(axi_arburst),
      .i_arlock (axi_arlock),
      .i_arcache(axi_arcache),
      .i_arprot (axi_arprot),
      .i_arvalid(axi_arvalid),
      .i_arready(axi_arready),
      .i_rid    (axi_rid),
      .i_rlast  (axi_rlast),
      .i_rvalid (axi_rvalid),
      .i_rready (axi_rready)
  );

  pnp_apb_bfm #(
      .AW         (APB_AW),
      .DW         (APB_DW),
      .DRIVE_DELAY(DRIVE_DELAY)
  ) u_apb (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_psel   (apb_psel),
      .o_penable(apb_penable),
      .o_pwrite (apb_pwrite),
      .o_paddr  (apb_paddr),
      .o_pwdata (apb_pwdata),
      .o_pstrb  (apb_pstrb),
      .o_pprot  (apb_pprot),
      .i_prdata (apb_prdata),
      .i_pready (apb_pready),
      .i_pslverr(apb_pslverr)
  );

`ifdef PNP_OWN_MON
  // Bind the monitor where the sequencer's slot table and the scratchpad nets are visible
  bind pnp_top pnp_own_mon u_own_mon (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enable    (tb_top.own_mon_enable),
      .i_slot_state(u_seq.slot_state),
      .i_slot_lo   (u_seq.slot_lo_r),
      .i_slot_hi   (u_seq.slot_hi_r),
      .i_itx_valid (itx_sp_valid),
      .i_itx_addr  (itx_sp_addr),
      .i_itx_gnt   (spad_itx_gnt),
      .i_vpr_valid (vpu_spr_valid),
      .i_vpr_addr  (vpu_spr_addr),
      .i_vpr_gnt   (spad_vpr_gnt),
      .i_vpw_valid (vpu_spw_valid),
      .i_vpw_addr  (vpu_spw_addr),
      .i_vpw_gnt   (spad_vpw_gnt),
      .i_dmw_valid (dma_spw_valid),
      .i_dmw_addr  (dma_spw_addr),
      .i_dmw_gnt   (spad_dmw_gnt),
      .i_dmr_valid (dma_spr_valid),
      .i_dmr_addr  (dma_spr_addr),
      .i_dmr_gnt   (spad_dmr_gnt)
  );
`endif

`ifndef PNP_NETLIST
  // Bind the weight-set monitor to the requests, the full-set flag and the swaps
  bind pnp_top pnp_wset_mon u_wset_mon (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (cmd_clear),
      .i_kreq_valid(seq_kreq_valid),
      .i_kreq_ready(ktx_kreq_ready),
      .i_kreq      (seq_kreq),
      .i_kset_full (ktx_kset_full),
      .i_swapped   (mac_swapped),
      .i_step_valid(seq_step_valid),
      .i_step_ready(itx_step_ready),
      .i_step      (seq_step),
      .i_mac_busy  (mac_busy)
  );
`endif

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= max_cycles) begin
      $display("TEST FAILED: watchdog expired after %0d cycles", cycle);
      $finish;
    end
  end

`ifndef PNP_NETLIST
  // Record the first and last cycle of a non-idle array step. A netlist has no
  // such net, so netlist runs leave the record out.
  always @(posedge clk) begin
    if (rst_n && u_dut.mac_busy === 1'b1) begin
      // Print idle gaps of at least +mac_gaps=N cycles, to show how close layers follow each other
      if (mac_gap_floor > 0 && mac_busy_cycles != 0 && cycle - mac_last - 1 >= mac_gap_floor &&
          mac_gaps_shown < GAP_REPORT_LIMIT) begin
        $display("MAC idle gap: %0d cycles, busy again at cycle %0d", cycle - mac_last - 1, cycle);
        mac_gaps_shown <= mac_gaps_shown + 1;
      end
      if (mac_busy_cycles == 0) mac_first <= cycle;
      mac_last <= cycle;
      mac_busy_cycles <= mac_busy_cycles + 1;
      note_layer_step(mac_busy_cycles);
    end
  end
`endif

  // Mark the first and last busy cycle of each layer; done counts the earlier busy cycles
  function automatic void note_layer_step(longint done);
    if (mac_layer >= mac_layer_steps.size()) return;
    if (done == mac_layer_base) mac_layer_first.push_back(cycle);
    if (done + 1 == mac_layer_base + mac_layer_steps[mac_layer]) begin
      mac_layer_last.push_back(cycle);
      mac_layer_base += mac_layer_steps[mac_layer];
      mac_layer++;
    end
  endfunction

  // Print each layer's busy span and the idle cycles between layers
  function automatic void report_mac_layers();
    longint total;
    longint span;
    if (mac_layer_steps.size() == 0) return;
    total = 0;
    foreach (mac_layer_steps[i]) total += mac_layer_steps[i];
    for (int i = 0; i < mac_layer_last.size(); i++) begin
      span = mac_layer_last[i] - mac_layer_first[i] + 1;
      $display("MAC layer %0d: %0d busy of %0d cycles, from cycle %0d to %0d (%0.2f%%)", i,
               mac_layer_steps[i], span, mac_layer_first[i], mac_layer_last[i],
               100.0 * real'(mac_layer_steps[i]) / real'(span));
    end
    for (int i = 0; i + 1 < mac_layer_last.size(); i++) begin
      $display("MAC layer boundary %0d: %0d idle cycles", i,
               mac_layer_first[i+1] - mac_layer_last[i] - 1);
    end
    if (mac_busy_cycles != total) begin
      fail_text(0, $sformatf("MAC busy cycles %0d, the model's tile steps %0d", mac_busy_cycles,
                             total));
    end
  endfunction

  // Print the array's busy share from the first to the last tile
  function automatic void report_mac_busy();
    longint span;
    real percent;
    span = (mac_busy_cycles == 0) ? 0 : mac_last - mac_first + 1;
    percent = (span == 0) ? 0.0 : 100.0 * real'(mac_busy_cycles) / real'(span);
    $display("MAC busy: %0d of %0d cycles from first to last tile (%0.2f%%)", mac_busy_cycles,
             span, percent);
    $display("MAC idle: %0d cycles from first to last tile", span - mac_busy_cycles);
  endfunction

  // Report one failed check
  function automatic void fail(int line_no, string what, longint unsigned addr,
                               longint unsigned expected, longint unsigned seen);
    errors++;
    $display("CHECK FAILED line %0d: %s address 0x%0h expected 0x%0h seen 0x%0h", line_no, what,
             addr, expected, seen);
  endfunction

  function automatic void fail_text(int line_no, string what);
    errors++;
    $display("CHECK FAILED line %0d: %s", line_no, what);
  endfunction

  // Wait in whole cycles from the drive point
  task automatic idle(int unsigned cycles);
    repeat (cycles) @(posedge clk);
    #(DRIVE_DELAY);
  endtask

  // Expected memory image
  byte unsigned expect_mem[longint unsigned];

  function automatic void load_expect(string file);
    int fd;
    int line_no;
    string line;
    string text;
    longint unsigned addr;
    fd = $fopen(file, "r");
    if (fd == 0) begin
      fail_text(0, $sformatf("cannot open %s", file));
      return;
    end
    line_no = 0;
    while (!$feof(
        fd
    )) begin
      line = "";
      void'($fgets(line, fd));
      line_no++;
      if (line.len() == 0 || line[0] == "#" || line[0] == NEWLINE) continue;
      if ($sscanf(line, "E %h %s", addr, text) != 2 || text.len() % 2 != 0) begin
        fail_text(0, $sformatf("%s:%0d: cannot parse '%s'", file, line_no, line));
        continue;
      end
      for (int b = 0; b < text.len() / 2; b++) begin
        expect_mem[addr+longint'(b)] = byte'(text.substr(2 * b, 2 * b + 1).atohex());
      end
    end
    $fclose(fd);
  endfunction

  // Compare memory and write counts with the expected image
  function automatic void check_memory(int line_no);
    longint unsigned addr;
    int unsigned reported;
    int unsigned count;
    reported = 0;
    foreach (expect_mem[a]) begin
      count = u_mem.write_count(a);
      if (u_mem.read_byte(a) != expect_mem[a]) begin
        if (reported < REPORT_LIMIT)
          fail(line_no, "memory byte", a, 64'(expect_mem[a]), 64'(u_mem.read_byte(a)));
        else errors++;
        reported++;
      end else if (count != 1) begin
        if (reported < REPORT_LIMIT) fail(line_no, "write count", a, 1, 64'(count));
        else errors++;
        reported++;
      end
    end
    if (u_mem.written_first(addr)) begin
      do begin
        if (!expect_mem.exists(addr)) begin
          if (reported < REPORT_LIMIT) begin
            fail(line_no, "write outside the expected bytes", addr, 0, 64'(u_mem.write_count(addr
                 )));
          end else begin
            errors++;
          end
          reported++;
        end
      end while (u_mem.written_next(
          addr
      ));
    end
    if (reported > REPORT_LIMIT) begin
      $display("CHECK FAILED line %0d: %0d more memory mismatches not listed", line_no,
               reported - REPORT_LIMIT);
    end
    $display("check at line %0d: %0d expected bytes, %0d mismatches", line_no, expect_mem.size(),
             reported);
  endfunction

  // Register map; an access to any other word answers PSLVERR
  function automatic bit mapped(logic [APB_AW-1:0] addr);
    logic [APB_AW-1:0] word;
    word = addr & ~APB_AW'(3);
    return word inside {REG_ID, REG_CTRL, REG_STATUS, REG_RING_BASE_LO, REG_RING_BASE_HI,
                        REG_RING_SIZE, REG_PROD_IDX, REG_CONS_IDX, REG_IRQ_STATUS,
                        REG_IRQ_ENABLE, REG_EVENT, REG_EVENT_SET, REG_EVENT_CLR, REG_ERR_CODE,
                        REG_ERR_INDEX, REG_ERR_ADDR_LO, REG_ERR_ADDR_HI, REG_CYCLE_LO,
                        REG_CYCLE_HI, REG_MAC_BUSY_LO, REG_MAC_BUSY_HI, REG_STALL_LOAD,
                        REG_STALL_STORE, REG_STALL_AR, REG_STALL_W};
  endfunction

  // APB commands
  task automatic apb_write_cmd(int line_no, logic [APB_AW-1:0] addr, logic [APB_DW-1:0] data,
                               logic [APB_DW/8-1:0] strb, bit expect_err);
    u_apb.write(addr, data, strb);
    if (u_apb.last_slverr !== expect_err) begin
      fail(line_no, "PSLVERR of a write", longint'(addr), longint'(expect_err),
           longint'(u_apb.last_slverr));
    end
    if (u_apb.last_wait != 0)
      fail(line_no, "wait states of a write", longint'(addr), 0, longint'(u_apb.last_wait));
  endtask

  task automatic apb_read_cmd(int line_no, logic [APB_AW-1:0] addr, logic [APB_DW-1:0] expected,
                              logic [APB_DW-1:0] mask, bit expect_err);
    logic [APB_DW-1:0] data;
    logic slverr;
    u_apb.read(addr, data, slverr);
    if (slverr !== expect_err) begin
      fail(line_no, "PSLVERR of a read", longint'(addr), longint'(expect_err), longint'(slverr));
    end
    if ((data & mask) !== (expected & mask)) begin
      fail(line_no, "read data", longint'(addr), 64'(expected & mask), 64'(data & mask));
    end
    // Print reads that check nothing, for the measurement cases
    if (mask == '0 && !expect_err) begin
      $display("[%0d] line %0d: register 0x%03h reads 0x%08h (%0d)", cycle, line_no, addr, data,
               data);
    end
    if (u_apb.last_wait != 0)
      fail(line_no, "wait states of a read", longint'(addr), 0, longint'(u_apb.last_wait));
  endtask

  task automatic wait_irq_cmd(int line_no, string kind, longint limit);
    longint waited;
    logic   line_level;
    waited = 0;
    forever begin
      line_level = (kind == "done") ? irq_done : irq_error;
      if (line_level === 1'b1) break;
      if (waited >= limit) begin
        fail_text(line_no, $sformatf("no %s interrupt within %0d cycles", kind, limit));
        break;
      end
      idle(1);
      waited++;
    end
  endtask

  task automatic wait_reg_cmd(int line_no, logic [APB_AW-1:0] addr, logic [APB_DW-1:0] value,
                              logic [APB_DW-1:0] mask, longint limit);
    logic [APB_DW-1:0] data;
    logic slverr;
    longint start;
    start = cycle;
    forever begin
      u_apb.read(addr, data, slverr);
      if (!slverr && (data & mask) == (value & mask)) break;
      if (cycle - start >= limit) begin
        fail(line_no, $sformatf("register not reached within %0d cycles,", limit), longint'(addr),
             64'(value & mask), 64'(data & mask));
        break;
      end
    end
  endtask

  task automatic reset_cmd(int unsigned cycles);
    $display("[%0d] reset with %0d read and %0d write bursts outstanding", cycle,
             u_check.rd_count_r, u_check.wr_count_r);
    rst_n = 1'b0;
    mem_rst_n = 1'b0;
    u_apb.probe_reset(cycles);
    rst_n = 1'b1;
    mem_rst_n = 1'b1;
  endtask

  // Wait until at least count bursts of one direction are outstanding
  task automatic wait_outstanding_cmd(int line_no, bit is_write, int unsigned count, longint limit);
    longint waited;
    waited = 0;
    while ((is_write ? u_check.wr_count_r : u_check.rd_count_r) < count) begin
      if (waited >= limit) begin
        fail_text(line_no, $sformatf(
                  "fewer than %0d %s bursts outstanding within %0d cycles",
                  count,
                  is_write ? "write" : "read",
                  limit
                  ));
        break;
      end
      idle(1);
      waited++;
    end
  endtask

  // Reset the block alone. The memory model keeps running, so nothing may be outstanding.
  task automatic reset_dut_only_cmd(int line_no, int unsigned cycles);
    if (u_check.rd_count_r != 0 || u_check.wr_count_r != 0 || u_check.aw_len_q.size() != 0) begin
      fail_text(line_no, $sformatf(
                "%0d read, %0d write and %0d write data bursts outstanding at a block-only reset",
                u_check.rd_count_r,
                u_check.wr_count_r,
                u_check.aw_len_q.size()
                ));
    end
    rst_n = 1'b0;
    u_apb.probe_reset(cycles);
    rst_n = 1'b1;
  endtask

  // Error responses by name
  function automatic bit parse_dir(string text, output bit is_write);
    is_write = text == "wr";
    return text == "wr" || text == "rd";
  endfunction

  function automatic bit parse_resp(string text, output bit decerr);
    decerr = text == "decerr";
    return text == "decerr" || text == "slverr";
  endfunction

  // Split a line into words
  function automatic void split(string line, output string words[$]);
    int start;
    bit blank;
    words.delete();
    start = -1;
    for (int i = 0; i <= line.len(); i++) begin
      blank = i == line.len() || line[i] == " " || line[i] == TAB || line[i] == NEWLINE ||
          line[i] == RETURN;
      if (blank && start >= 0) begin
        words.push_back(line.substr(start, i - 1));
        start = -1;
      end else if (!blank && start < 0) begin
        start = i;
      end
    end
  endfunction

  // Parse a number word; ok drops to zero on a bad digit
  function automatic longint unsigned number(string word, int radix, inout bit ok);
    longint unsigned value;
    int digit;
    value = 0;
    if (word.len() == 0) ok = 1'b0;
    for (int i = 0; i < word.len(); i++) begin
      if (word[i] >= "0" && word[i] <= "9") digit = int'(word[i]) - int'("0");
      else if (word[i] >= "a" && word[i] <= "f") digit = int'(word[i]) - int'("a") + 10;
      else if (word[i] >= "A" && word[i] <= "F") digit = int'(word[i]) - int'("A") + 10;
      else if (word[i] == "_") continue;
      else digit = radix;
      if (digit >= radix) ok = 1'b0;
      value = value * longint'(radix) + longint'(digit);
    end
    return value;
  endfunction

  // Run the case's script, one command a line
  task automatic run_script(string file);
    int fd;
    int line_no;
    string line;
    string words[$];
    string cmd;
    longint unsigned arg[4];
    bit ok;
    bit is_write;
    bit decerr;
    int seed;
    fd = $fopen(file, "r");
    if (fd == 0) begin
      fail_text(0, $sformatf("cannot open %s", file));
      return;
    end
    seed = int'($urandom);
    line_no = 0;
    while (!$feof(
        fd
    ) && !script_ended) begin
      line = "";
      void'($fgets(line, fd));
      line_no++;
      for (int i = 0; i < line.len(); i++) begin
        if (line[i] == "#") begin
          line = line.substr(0, i - 1);
          break;
        end
      end
      split(line, words);
      if (words.size() == 0) continue;
      cmd = words[0];
      $write("[%0d] line %0d:", cycle, line_no);
      foreach (words[i]) $write(" %s", words[i]);
      $write("\n");

      // Numbers: counts are decimal, addresses and data hexadecimal
      ok  = 1'b1;
      arg = '{default: 0};
      case (cmd)
        "axi_cfg", "idle", "reset", "reset_dut_only", "inject_count", "wait_irq", "expect_irq",
            "wait_outstanding", "expect_read_beats", "expect_read_beats_most": begin
          for (int i = 1; i < words.size() && i <= 5; i++) begin
            if (words[i] != "rd" && words[i] != "wr" && words[i] != "slverr" &&
                words[i] != "decerr" && words[i] != "done" && words[i] != "error") begin
              arg[i-1] = number(words[i], 10, ok);
            end
          end
        end
        "wait_reg": begin
          for (int i = 1; i < words.size() && i <= 3; i++) arg[i-1] = number(words[i], 16, ok);
          if (words.size() > 4) arg[3] = number(words[4], 10, ok);
        end
        default: begin
          for (int i = 1; i < words.size() && i <= 4; i++) begin
            if (words[i] != "rd" && words[i] != "wr" && words[i] != "slverr" &&
                words[i] != "decerr") begin
              arg[i-1] = number(words[i], 16, ok);
            end
          end
        end
      endcase
      if (!ok) begin
        fail_text(line_no, "bad number");
        continue;
      end

      case (cmd)
        "axi_cfg": begin
          if (words.size() != 6) fail_text(line_no, "axi_cfg takes five numbers");
          else begin
            u_mem.configure(int'(number(words[1], 10, ok)), int'(number(words[2], 10, ok)),
                            int'(number(words[3], 10, ok)), number(words[4], 10, ok) != 0, number(
                            words[5], 10, ok) != 0, seed);
          end
        end
        "inject_range": begin
          if (words.size() != 5 || !parse_dir(
                  words[1], is_write
              ) || !parse_resp(
                  words[2], decerr
              )) begin
            fail_text(line_no, "inject_range takes rd|wr slverr|decerr lo hi");
          end else begin
            u_mem.inject_range(arg[2], arg[3], is_write, decerr);
          end
        end
        "inject_count": begin
          if (words.size() != 4 || !parse_dir(
                  words[1], is_write
              ) || !parse_resp(
                  words[2], decerr
              )) begin
            fail_text(line_no, "inject_count takes rd|wr slverr|decerr n");
          end else begin
            u_mem.inject_count(is_write, int'(arg[2]), decerr);
          end
        end
        "clear_injections": u_mem.clear_injections();
        "apb_write", "apb_write_err": begin
          if (words.size() < 3 || words.size() > 4) begin
            fail_text(line_no, "apb_write takes addr data [strobes]");
          end else begin
            apb_write_cmd(line_no, APB_AW'(arg[0]), APB_DW'(arg[1]),
                          words.size() > 3 ? (APB_DW / 8)'(arg[2]) : '1,
                          cmd == "apb_write_err" || !mapped(APB_AW'(arg[0])));
          end
        end
        "apb_read": begin
          if (words.size() < 3 || words.size() > 4) begin
            fail_text(line_no, "apb_read takes addr expected [mask]");
          end else begin
            apb_read_cmd(line_no, APB_AW'(arg[0]), APB_DW'(arg[1]),
                         words.size() > 3 ? APB_DW'(arg[2]) : '1, 1'b0);
          end
        end
        "apb_read_err": begin
          if (words.size() != 2) fail_text(line_no, "apb_read_err takes addr");
          else apb_read_cmd(line_no, APB_AW'(arg[0]), '0, '1, 1'b1);
        end
        "wait_irq": begin
          if (words.size() != 3 || !(words[1] == "done" || words[1] == "error")) begin
            fail_text(line_no, "wait_irq takes done|error cycles");
          end else begin
            wait_irq_cmd(line_no, words[1], longint'(arg[1]));
          end
        end
        "expect_irq": begin
          if (words.size() != 3 || !(words[1] == "done" || words[1] == "error")) begin
            fail_text(line_no, "expect_irq takes done|error 0|1");
          end else if (((words[1] == "done") ? irq_done : irq_error) !== (arg[1] != 0)) begin
            fail(line_no, $sformatf("%s interrupt level", words[1]), 0, arg[1],
                 64'((words[1] == "done") ? irq_done : irq_error));
          end
        end
        "wait_reg": begin
          if (words.size() != 5) fail_text(line_no, "wait_reg takes addr value mask cycles");
          else begin
            wait_reg_cmd(line_no, APB_AW'(arg[0]), APB_DW'(arg[1]), APB_DW'(arg[2]),
                         longint'(arg[3]));
          end
        end
        "wait_outstanding": begin
          if (words.size() != 4 || !parse_dir(words[1], is_write) || arg[1] == 0) begin
            fail_text(line_no, "wait_outstanding takes rd|wr count cycles, count at least 1");
          end else begin
            wait_outstanding_cmd(line_no, is_write, int'(arg[1]), longint'(arg[2]));
          end
        end
        "idle": begin
          if (words.size() != 2) fail_text(line_no, "idle takes cycles");
          else idle(int'(arg[0]));
        end
        "reset": begin
          if (words.size() != 2 || arg[0] == 0)
            fail_text(line_no, "reset takes cycles, at least 1");
          else reset_cmd(int'(arg[0]));
        end
        "reset_dut_only": begin
          if (words.size() != 2 || arg[0] == 0)
            fail_text(line_no, "reset_dut_only takes cycles, at least 1");
          else reset_dut_only_cmd(line_no, int'(arg[0]));
        end
        "mac_steps": begin
          if (words.size() < 2 || mac_busy_cycles != 0) begin
            fail_text(line_no, "mac_steps takes the steps of each layer, before the first step");
          end else begin
            mac_layer_steps.delete();
            for (int i = 1; i < words.size(); i++) begin
              mac_layer_steps.push_back(longint'(number(words[i], 10, ok)));
            end
            if (!ok) fail_text(line_no, "bad number");
          end
        end
        "wset_layers": begin
          if (words.size() < 2) begin
            fail_text(line_no, "wset_layers takes the weight sets of each layer");
          end else begin
            longint sets[$];
            for (int i = 1; i < words.size(); i++) begin
              sets.push_back(longint'(number(words[i], 10, ok)));
            end
            if (!ok) fail_text(line_no, "bad number");
`ifndef PNP_NETLIST
            if (ok) u_dut.u_wset_mon.set_layers(sets);
`endif
          end
        end
        "expect_read_beats": begin
          if (words.size() != 2) begin
            fail_text(line_no, "expect_read_beats takes the least count of read beats");
          end else if (u_mem.beats_seen(1'b0) < arg[0]) begin
            fail(line_no, "read beats at least", 0, arg[0], u_mem.beats_seen(1'b0));
          end
        end
        "expect_read_beats_most": begin
          if (words.size() != 2) begin
            fail_text(line_no, "expect_read_beats_most takes the most count of read beats");
          end else if (u_mem.beats_seen(1'b0) > arg[0]) begin
            fail(line_no, "read beats at most", 0, arg[0], u_mem.beats_seen(1'b0));
          end
        end
        "mark_writes": u_mem.clear_write_counts();
        "check": check_memory(line_no);
        "end": script_ended = 1'b1;
        default: fail_text(line_no, $sformatf("unknown command '%s'", cmd));
      endcase
    end
    $fclose(fd);
    if (!script_ended) fail_text(line_no, "script ends without an end command");
  endtask

  // Main sequence
  initial begin
    errors = 0;
    cycle = 0;
    mac_busy_cycles = 0;
    mac_first = 0;
    mac_last = 0;
    mac_gap_floor = 0;
    mac_gaps_shown = 0;
    mac_layer_base = 0;
    mac_layer = 0;
    void'($value$plusargs("mac_gaps=%d", mac_gap_floor));
    script_ended = 1'b0;
    max_cycles   = MAX_CYCLES_DEFAULT;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    own_mon_enable = !$test$plusargs("no_own_mon");
`ifdef PNP_OWN_MON
    $display("ownership monitor bound, %0s", own_mon_enable ? "enabled" : "disabled");
`endif
    rst_n = 1'b0;
    mem_rst_n = 1'b0;
    if (!$value$plusargs("case=%s", case_dir)) begin
      fail_text(0, "no +case=<folder> given");
    end else begin
      $display("case %s", case_dir);
      u_mem.load_hex({case_dir, "/mem.hex"});
      load_expect({case_dir, "/expect.hex"});
      repeat (RESET_CYCLES) @(posedge clk);
      #(DRIVE_DELAY);
      rst_n = 1'b1;
      mem_rst_n = 1'b1;
      run_script({case_dir, "/script.txt"});
    end
    idle(4);
`ifndef PNP_NETLIST
    report_mac_busy();
    report_mac_layers();
    u_dut.u_wset_mon.report();
    errors += u_dut.u_wset_mon.check_counts();
`endif
    $display("AXI bursts seen: %0d reads, %0d writes", u_mem.bursts_seen(1'b0), u_mem.bursts_seen(
             1'b1));
    $display("AXI read traffic: %0d bursts, %0d beats, %0d bytes", u_mem.bursts_seen(1'b0),
             u_mem.beats_seen(1'b0), u_mem.beats_seen(1'b0) * longint'(AXI_DW / 8));
    $display("AXI write traffic: %0d bursts, %0d beats, %0d bytes strobed", u_mem.bursts_seen(1'b1),
             u_mem.beats_seen(1'b1), u_mem.write_bytes_strobed());
    $display("AXI bursts outstanding at the end: %0d reads, %0d writes", u_check.rd_count_r,
             u_check.wr_count_r);
    if (u_mem.load_errors != 0)
      fail_text(0, $sformatf("%0d errors loading mem.hex", u_mem.load_errors));
    if (u_check.failures != 0)
      fail_text(0, $sformatf("%0d AXI protocol failures", u_check.failures));
    if (u_apb.failures != 0) fail_text(0, $sformatf("%0d APB failures", u_apb.failures));
`ifdef PNP_OWN_MON
    if (u_dut.u_own_mon.failures != 0) begin
      fail_text(0, $sformatf("%0d ownership failures", u_dut.u_own_mon.failures));
    end
`endif
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d checks failed", errors);
    $finish;
  end

endmodule
