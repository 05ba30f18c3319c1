// Command processor testbench

// Counts of mixed widths meet in one 64-bit compare
// verilator lint_off WIDTHEXPAND

module tb_pnp_cmd;
  import pnp_pkg::*;

  localparam int unsigned MAX_CYCLES_DEFAULT = 400_000;
  localparam int unsigned DESC_W = DESC_BYTES * 8;
  localparam int unsigned POLL_LIMIT = 20_000;

  typedef logic [DESC_W-1:0] raw_t;

  typedef struct {
    idx_t   idx;
    raw_t   raw;
    longint handed;
    longint done_at;
  } held_t;

  typedef struct {
    idx_t   idx;
    addr_t  addr;
    longint ready_at;
  } fetch_t;

  // Clock, reset and cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cnt = 0;
  longint max_cycles = MAX_CYCLES_DEFAULT;
  int failures = 0;
  string test_name = "regs";

  always #5 clk = ~clk;

  always @(posedge clk) cnt <= cnt + 1;

  // DUT ports
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_AW-1:0] paddr = '0;
  logic [APB_DW-1:0] pwdata = '0;
  logic [APB_DW/8-1:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [APB_DW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic fetch_valid;
  addr_t fetch_addr;
  idx_t fetch_idx;
  logic fetch_ready = 1'b0;
  logic beat_valid = 1'b0;
  logic [AXI_DW-1:0] beat_data = '0;
  logic beat_last = 1'b0;
  logic desc_valid;
  desc_t desc;
  idx_t desc_idx;
  logic desc_ready = 1'b0;
  logic done_valid;
  idx_t done_idx;
  logic inval_valid = 1'b0;
  idx_t inval_idx = '0;
  inval_e inval_code = INV_MODE;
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
  logic seq_idle;
  logic dma_idle;
  logic dp_idle;
  logic mac_busy = 1'b0;
  logic stall_load = 1'b0;
  logic stall_store = 1'b0;
  logic stall_ar = 1'b0;
  logic stall_w = 1'b0;
  logic irq_done;
  logic irq_error;

  pnp_cmd u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_apb_psel(psel),
      .i_apb_penable(penable),
      .i_apb_pwrite(pwrite),
      .i_apb_paddr(paddr),
      .i_apb_pwdata(pwdata),
      .i_apb_pstrb(pstrb),
      .i_apb_pprot(pprot),
      .o_apb_prdata(prdata),
      .o_apb_pready(pready),
      .o_apb_pslverr(pslverr),
      .o_fetch_valid(fetch_valid),
      .o_fetch_addr(fetch_addr),
      .o_fetch_idx(fetch_idx),
      .i_fetch_ready(fetch_ready),
      .i_fetch_beat_valid(beat_valid),
      .i_fetch_beat_data(beat_data),
      .i_fetch_beat_last(beat_last),
      .o_desc_valid(desc_valid),
      .o_desc(desc),
      .o_desc_idx(desc_idx),
      .i_desc_ready(desc_ready),
      .i_desc_done_valid(done_valid),
      .i_desc_done_idx(done_idx),
      .i_inval_valid(inval_valid),
      .i_inval_idx(inval_idx),
      .i_inval_code(inval_code),
      .i_dma_err_valid(err_valid),
      .i_dma_err_code(err_code),
      .i_dma_err_idx(err_idx),
      .i_dma_err_addr(err_addr),
      .o_abort(abort),
      .o_drop_valid(drop_valid),
      .o_drop_idx(drop_idx),
      .o_cons_idx(cons_idx),
      .o_ring_mask(ring_mask),
      .o_clear(clear),
      .i_seq_idle(seq_idle),
      .i_dma_idle(dma_idle),
      .i_dp_idle(dp_idle),
      .i_mac_busy(mac_busy),
      .i_stall_load(stall_load),
      .i_stall_store(stall_store),
      .i_stall_ar(stall_ar),
      .i_stall_w(stall_w),
      .o_irq_done(irq_done),
      .o_irq_error(irq_error)
  );

  // Completions and DMA errors come from the models or from a test directly
  logic auto_done_valid = 1'b0;
  idx_t auto_done_idx = '0;
  logic man_done_valid = 1'b0;
  idx_t man_done_idx = '0;
  logic fe_valid = 1'b0;
  err_code_e fe_code = ERR_NONE;
  idx_t fe_idx = '0;
  addr_t fe_addr = '0;
  logic te_valid = 1'b0;
  err_code_e te_code = ERR_NONE;
  idx_t te_idx = '0;
  addr_t te_addr = '0;

  assign done_valid = auto_done_valid || man_done_valid;
  assign done_idx = man_done_valid ? man_done_idx : auto_done_idx;
  assign err_valid = fe_valid || te_valid;
  assign err_code = fe_valid ? fe_code : te_code;
  assign err_idx = fe_valid ? fe_idx : te_idx;
  assign err_addr = fe_valid ? fe_addr : te_addr;

  always @(negedge clk) begin
    if (auto_done_valid && man_done_valid) fail("test and tiler model complete in one cycle");
    if (fe_valid && te_valid) fail("test and fetch model report errors in one cycle");
  end

  // Checks

  task automatic fail(input string msg);
    failures++;
    $display("MISMATCH at cycle %0d: %s", cnt, msg);
  endtask

  task automatic expect_eq(input string what, input longint got, input longint exp);
    if (got !== exp) begin
      fail($sformatf("%s is 0x%0h, expected 0x%0h", what, got, exp));
    end
  endtask

  // Cycle watchdog
  always @(posedge clk) begin
    if (cnt > max_cycles) begin
      $display("TEST FAILED: cycle watchdog at %0d cycles in test %s", cnt, test_name);
      $finish;
    end
  end

  // APB master

  longint apb_access_cnt = 0;

  task automatic apb_xfer(input bit is_write, input logic [APB_AW-1:0] addr,
                          input logic [APB_DW-1:0] data, input logic [APB_DW/8-1:0] strb,
                          input bit start_now, output logic [APB_DW-1:0] rdata,
                          output logic slverr);
    if (!start_now) @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= is_write;
    paddr <= addr;
    pwdata <= is_write ? data : '0;
    pstrb <= is_write ? strb : '0;
    @(posedge clk);
    penable <= 1'b1;
    @(negedge clk);
    if (!pready) begin
      fail($sformatf("wait state on APB access to 0x%03h", addr));
      while (!pready) @(negedge clk);
    end
    rdata  = prdata;
    slverr = pslverr;
    @(posedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    pwrite <= 1'b0;
  endtask

  task automatic wr(input logic [APB_AW-1:0] addr, input logic [APB_DW-1:0] data,
                    input logic [APB_DW/8-1:0] strb = 4'hF);
    logic [APB_DW-1:0] rdata;
    logic slverr;
    apb_xfer(1'b1, addr, data, strb, 1'b0, rdata, slverr);
    if (slverr) fail($sformatf("PSLVERR on write to 0x%03h", addr));
  endtask

  task automatic rd(input logic [APB_AW-1:0] addr, output logic [APB_DW-1:0] data);
    logic slverr;
    apb_xfer(1'b0, addr, '0, '0, 1'b0, data, slverr);
    if (slverr) fail($sformatf("PSLVERR on read of 0x%03h", addr));
  endtask

  task automatic expect_reg(input logic [APB_AW-1:0] addr, input logic [APB_DW-1:0] exp,
                            input logic [APB_DW-1:0] mask = '1);
    logic [APB_DW-1:0] data;
    rd(addr, data);
    if ((data & mask) !== (exp & mask)) begin
      fail($sformatf(
           "register 0x%03h reads 0x%08h, expected 0x%08h (mask 0x%08h)", addr, data, exp, mask));
    end
  endtask

  // Poll a register until its masked value matches
  task automatic poll_reg(input logic [APB_AW-1:0] addr, input logic [APB_DW-1:0] exp,
                          input logic [APB_DW-1:0] mask = '1);
    logic [APB_DW-1:0] data;
    int polls = 0;
    do begin
      rd(addr, data);
      polls++;
    end while (((data & mask) !== (exp & mask)) && polls < POLL_LIMIT);
    if (polls >= POLL_LIMIT) begin
      fail($sformatf("register 0x%03h stuck at 0x%08h, waiting for 0x%08h", addr, data, exp));
    end
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // Record the access phases of the bus
  always @(posedge clk) begin
    if (psel && penable && pready) apb_access_cnt <= cnt;
  end

  // PREADY is low from the first reset edge on; the top level gates it
  // with the reset input before that edge
  logic reset_edge_seen;

  always @(posedge clk) begin
    reset_edge_seen <= !rst_n;
  end

  always @(negedge clk) begin
    if (!rst_n && reset_edge_seen && pready) fail("PREADY high after a reset edge");
  end

  // Descriptor ring in memory

  raw_t ring_mem[addr_t];
  addr_t tb_base = '0;
  int tb_log = 0;
  idx_t tb_mask = '0;
  idx_t tb_prod = '0;

  function automatic addr_t entry_addr(input idx_t idx);
    return tb_base + addr_t'(idx) * DESC_BYTES;
  endfunction

  function automatic idx_t next_idx(input idx_t idx, input int n = 1);
    return idx_t'((int'(idx) + n) & int'(tb_mask));
  endfunction

  // Random descriptor words with the given flags
  function automatic raw_t make_desc(input bit irq, input bit fence, input logic [7:0] wait_mask,
                                     input logic [7:0] set_mask);
    raw_t raw;
    logic [31:0] word;
    for (int w = 0; w < 32; w++) begin
      word = $urandom;
      raw[w*32+:32] = word;
    end
    word = $urandom & 32'h0000_FFFF;
    word[3:0] = 4'($urandom_range(0, 5));
    word[16] = irq;
    word[17] = fence;
    raw[31:0] = word;
    raw[3*32+16+:8] = wait_mask;
    raw[3*32+24+:8] = set_mask;
    return raw;
  endfunction

  task automatic put_desc(input idx_t idx, input raw_t raw);
    ring_mem[entry_addr(idx)] = raw;
  endtask

  // Write a descriptor at the producer index and advance it in the model only
  task automatic push_desc(input bit irq, input bit fence, input logic [7:0] wait_mask,
                           input logic [7:0] set_mask);
    put_desc(tb_prod, make_desc(irq, fence, wait_mask, set_mask));
    tb_prod = next_idx(tb_prod);
  endtask

  task automatic setup_ring(input addr_t base, input int log2_size);
    tb_base = {base[AXI_AW-1:7], 7'h0};
    tb_log  = log2_size;
    tb_mask = idx_t'((1 << log2_size) - 1);
    wr(REG_RING_BASE_LO, tb_base[31:0]);
    wr(REG_RING_BASE_HI, 32'(tb_base[39:32]));
    wr(REG_RING_SIZE, 32'(log2_size));
  endtask

  // DMA fetch port model

  fetch_t fetch_q[$];
  int f_ready_pct = 100;
  int f_lat_min = 4;
  int f_lat_max = 30;
  int f_gap_pct = 20;
  int f_err_idx = -1;
  int f_err_count = 0;
  err_code_e f_err_code = ERR_FETCH_SLV;
  int f_beat = 0;
  int f_err_beat = 0;
  bit dma_busy = 1'b0;
  bit dp_busy = 1'b0;
  raw_t fetched[idx_t];
  longint fetch_cnt[idx_t];
  int fetches = 0;
  int prefetched = 0;

  assign dma_idle = (fetch_q.size() == 0) && !dma_busy;
  assign dp_idle  = !dp_busy;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_q.delete();
      fetch_ready <= 1'b0;
      beat_valid  <= 1'b0;
      beat_last   <= 1'b0;
      f_beat = 0;
      prefetched = 0;
    end else begin
      // Accept a request
      if (fetch_valid && fetch_ready) begin
        fetch_t f;
        f.idx = fetch_idx;
        f.addr = fetch_addr;
        f.ready_at = cnt + $urandom_range(f_lat_min, f_lat_max);
        if (fetch_addr !== entry_addr(fetch_idx)) begin
          fail($sformatf(
               "fetch of entry %0d at 0x%0h, expected 0x%0h",
               fetch_idx,
               fetch_addr,
               entry_addr(
                   fetch_idx
               )
               ));
        end
        if (fetch_q.size() != 0) fail("second fetch while one is in flight");
        fetch_q.push_back(f);
        fetch_cnt[fetch_idx] = cnt;
        fetches++;
        prefetched++;
        if (prefetched > 1) fail("more than one descriptor fetched ahead of the tiler");
      end
      fetch_ready <= ($urandom_range(1, 100) <= f_ready_pct);

      // Return the beats of the oldest request in order
      beat_valid <= 1'b0;
      beat_last <= 1'b0;
      fe_valid <= 1'b0;
      if (fetch_q.size() != 0 && cnt >= fetch_q[0].ready_at && $urandom_range(
              1, 100
          ) > f_gap_pct) begin
        raw_t raw;
        raw = ring_mem.exists(fetch_q[0].addr) ? ring_mem[fetch_q[0].addr] : '0;
        if (f_beat == 0) begin
          fetched[fetch_q[0].idx] = raw;
          f_err_beat = $urandom_range(0, DESC_BEATS - 1);
        end
        beat_valid <= 1'b1;
        beat_data  <= raw[f_beat*AXI_DW+:AXI_DW];
        beat_last  <= (f_beat == DESC_BEATS - 1);
        // An injected fetch error is reported at or before the last beat
        if (int'(fetch_q[0].idx) == f_err_idx && f_err_count > 0 && f_beat == f_err_beat) begin
          fe_valid <= 1'b1;
          fe_code  <= f_err_code;
          fe_idx   <= fetch_q[0].idx;
          fe_addr  <= fetch_q[0].addr;
          f_err_count--;
        end
        if (f_beat == DESC_BEATS - 1) begin
          f_beat = 0;
          void'(fetch_q.pop_front());
        end else begin
          f_beat++;
        end
      end
    end
  end

  // Tiler model

  held_t held[$];
  int t_ready_pct = 100;
  bit t_auto = 1'b1;
  int t_lat_min = 1;
  int t_lat_max = 40;
  bit t_done_dropped = 1'b0;
  bit t_busy = 1'b0;
  int handed = 0;
  int completions = 0;
  bit expect_any = 1'b1;
  idx_t expect_next = '0;
  longint handed_cnt[idx_t];
  longint done_cnt[idx_t];
  longint offer_cnt = 0;
  longint clear_cnt = 0;
  int clears = 0;
  logic desc_valid_q = 1'b0;

  assign seq_idle = (held.size() == 0) && !t_busy;

  function automatic bit is_dropped(input idx_t idx);
    idx_t age_idx;
    idx_t age_drop;
    age_idx  = (idx - cons_idx) & ring_mask;
    age_drop = (drop_idx - cons_idx) & ring_mask;
    return drop_valid && (age_idx >= age_drop);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      held.delete();
      desc_ready <= 1'b0;
      expect_any = 1'b1;
      desc_valid_q <= 1'b0;
      auto_done_valid <= 1'b0;
    end else begin
      desc_valid_q <= desc_valid;
      if (desc_valid && !desc_valid_q) offer_cnt <= cnt;
      if (clear) begin
        clear_cnt <= cnt;
        clears++;
        held.delete();
        expect_any = 1'b1;
        prefetched = 0;
      end

      // Take a descriptor
      if (desc_valid && desc_ready) begin
        held_t h;
        raw_t  raw;
        h.idx = desc_idx;
        h.handed = cnt;
        h.done_at = cnt + $urandom_range(t_lat_min, t_lat_max);
        if (held.size() != 0 && h.done_at < held[$].done_at) h.done_at = held[$].done_at + 1;
        raw   = fetched.exists(desc_idx) ? fetched[desc_idx] : '0;
        h.raw = raw;
        if (!fetched.exists(desc_idx)) fail($sformatf("entry %0d handed over unfetched", desc_idx));
        if (!expect_any && desc_idx !== expect_next) begin
          fail($sformatf("entry %0d handed over, expected %0d", desc_idx, expect_next));
        end
        if (desc !== desc_decode(raw)) fail($sformatf("entry %0d content differs", desc_idx));
        if (desc.irq !== raw[16] || desc.fence !== raw[17]
            || desc.event_wait !== raw[3*32+16+:8] || desc.event_set !== raw[3*32+24+:8]) begin
          fail($sformatf("entry %0d flags differ", desc_idx));
        end
        if (raw[17] && held.size() != 0) begin
          fail($sformatf("fenced entry %0d handed over while %0d older run", desc_idx, held.size()
               ));
        end
        if (abort || is_dropped(desc_idx)) begin
          fail($sformatf("dropped entry %0d handed over", desc_idx));
        end
        expect_any = 1'b0;
        expect_next = next_idx(desc_idx);
        handed_cnt[desc_idx] = cnt;
        held.push_back(h);
        handed++;
        prefetched--;
      end
      desc_ready <= ($urandom_range(1, 100) <= t_ready_pct);

      // Complete in ring order; dropped entries drain, and may still report done
      if (t_auto) begin
        auto_done_valid <= 1'b0;
        if (held.size() != 0 && cnt >= held[0].done_at) begin
          if (abort || is_dropped(held[0].idx)) begin
            if (t_done_dropped) begin
              auto_done_valid <= 1'b1;
              auto_done_idx   <= held[0].idx;
            end
            void'(held.pop_front());
          end else begin
            auto_done_valid <= 1'b1;
            auto_done_idx   <= held[0].idx;
            done_cnt[held[0].idx] = cnt;
            completions++;
            void'(held.pop_front());
          end
        end
      end
    end
  end

  // Complete the oldest held entry in the next cycle (manual mode)
  task automatic complete_head();
    if (held.size() == 0) begin
      fail("no entry to complete");
      return;
    end
    man_done_valid <= 1'b1;
    man_done_idx   <= held[0].idx;
    done_cnt[held[0].idx] = cnt;
    completions++;
    void'(held.pop_front());
    @(posedge clk);
    man_done_valid <= 1'b0;
  endtask

  // Drain every held entry, reporting done for each (manual mode)
  task automatic drain_held(input bit report);
    while (held.size() != 0) begin
      if (report) begin
        man_done_valid <= 1'b1;
        man_done_idx   <= held[0].idx;
      end
      void'(held.pop_front());
      @(posedge clk);
      man_done_valid <= 1'b0;
    end
  endtask

  // Wait until a given number of entries has been handed over
  task automatic wait_handed(input int n);
    int guard = 0;
    while (handed < n && guard < POLL_LIMIT) begin
      @(posedge clk);
      guard++;
    end
    if (handed < n) fail($sformatf("only %0d of %0d entries handed over", handed, n));
  endtask

  // Drive one DMA error report in the next cycle
  task automatic dma_error(input err_code_e code, input idx_t idx, input addr_t addr);
    te_valid <= 1'b1;
    te_code  <= code;
    te_idx   <= idx;
    te_addr  <= addr;
    @(posedge clk);
    te_valid <= 1'b0;
  endtask

  task automatic invalid(input idx_t idx, input inval_e code);
    inval_valid <= 1'b1;
    inval_idx   <= idx;
    inval_code  <= code;
    @(posedge clk);
    inval_valid <= 1'b0;
  endtask

  // Remove a held entry that was reported invalid
  task automatic forget(input idx_t idx);
    foreach (held[i]) begin
      if (held[i].idx == idx) begin
        held.delete(i);
        return;
      end
    end
  endtask

  // Reset

  task automatic reset_dut(input int cycles = 4);
    @(posedge clk);
    rst_n <= 1'b0;
    dma_busy <= 1'b0;
    dp_busy <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    tb_prod = '0;
    fetched.delete();
    handed = 0;
    completions = 0;
    fetches = 0;
    clears = 0;
  endtask

  `include "tb_pnp_cmd_tests.svh"

  // Run

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    $display("tb_pnp_cmd: test %s", test_name);
    reset_dut();
    case (test_name)
      "regs": test_regs();
      "ring": test_ring();
      "fence_event": test_fence_event();
      "counters": test_counters();
      "errors": test_errors();
      "abort": test_abort();
      "reset": test_reset();
      "random": test_random();
      "random_errors": test_random_errors();
      "enable": test_enable();
      "abort_meet": test_abort_meet();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    wait_cycles(10);
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", failures);
    end
    $finish;
  end

endmodule
