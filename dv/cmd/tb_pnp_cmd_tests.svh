// Command processor test cases

// Status bits and control values
localparam logic [31:0] ST_BUSY = 32'h01;
localparam logic [31:0] ST_HALTED = 32'h02;
localparam logic [31:0] ST_ABORTING = 32'h04;
localparam logic [31:0] ST_FENCE_WAIT = 32'h08;
localparam logic [31:0] ST_EVENT_WAIT = 32'h10;
localparam logic [31:0] CT_ENABLE = 32'h1;
localparam logic [31:0] CT_ABORT = 32'h2;
localparam logic [31:0] CT_ERR_CLEAR = 32'h4;
localparam logic [31:0] CT_CNT_CLEAR = 32'h8;
localparam logic [31:0] IRQ_DONE = 32'h1;
localparam logic [31:0] IRQ_ERROR = 32'h2;
localparam logic [31:0] IRQ_ABORT_DONE = 32'h4;

longint last_done_cnt = 0;
longint last_abort_cnt = 0;
longint dp_free_cnt = 0;
logic dp_busy_q = 1'b0;
longint last_beat_cnt = 0;
longint mac_high[$];
longint stall_high[4][$];

// Record when completions, fetch beats and counter inputs were seen
always @(posedge clk) begin
  if (done_valid) last_done_cnt <= cnt;
  if (abort) last_abort_cnt <= cnt;
  dp_busy_q <= dp_busy;
  if (!dp_busy && dp_busy_q) dp_free_cnt <= cnt;
  if (beat_valid) last_beat_cnt <= cnt;
  if (mac_busy) mac_high.push_back(cnt);
  if (stall_load) stall_high[0].push_back(cnt);
  if (stall_store) stall_high[1].push_back(cnt);
  if (stall_ar) stall_high[2].push_back(cnt);
  if (stall_w) stall_high[3].push_back(cnt);
end

function automatic int count_after(ref longint cycles[$], input longint after);
  int n = 0;
  foreach (cycles[i]) begin
    if (cycles[i] > after) n++;
  end
  return n;
endfunction

// Cycles of a record strictly between two cycles
function automatic int count_between(ref longint cycles[$], input longint after,
                                     input longint limit);
  int n = 0;
  foreach (cycles[i]) begin
    if (cycles[i] > after && cycles[i] < limit) n++;
  end
  return n;
endfunction

function automatic addr_t random_base();
  addr_t base;
  base = {8'($urandom), 32'($urandom)};
  // Put the low base bits near the top now and then, so entries carry into bit 19
  if ($urandom_range(0, 1) == 1) base[18:7] = 12'hFFF - 12'($urandom_range(0, 3));
  return {base[AXI_AW-1:7], 7'h0};
endfunction

task automatic kick();
  wr(REG_PROD_IDX, 32'(tb_prod));
endtask

task automatic expect_error(input logic [3:0] code, input logic [7:0] check, input idx_t idx,
                            input addr_t addr);
  expect_reg(REG_ERR_CODE, {16'h0, check, 4'h0, code});
  expect_reg(REG_ERR_INDEX, 32'(idx));
  expect_reg(REG_ERR_ADDR_LO, addr[31:0]);
  expect_reg(REG_ERR_ADDR_HI, 32'(addr[39:32]));
endtask

task automatic expect_quiet(input int cycles, input string what);
  int fetches_before = fetches;
  int handed_before = handed;
  wait_cycles(cycles);
  if (fetches != fetches_before) fail($sformatf("fetch issued %s", what));
  if (handed != handed_before) fail($sformatf("entry handed over %s", what));
endtask

// Every register at its reset value
task automatic check_reset_values();
  expect_reg(REG_ID, ID_VALUE);
  expect_reg(REG_CTRL, 32'h0);
  expect_reg(REG_STATUS, 32'h0);
  expect_reg(REG_RING_BASE_LO, 32'h0);
  expect_reg(REG_RING_BASE_HI, 32'h0);
  expect_reg(REG_RING_SIZE, 32'h0);
  expect_reg(REG_PROD_IDX, 32'h0);
  expect_reg(REG_CONS_IDX, 32'h0);
  expect_reg(REG_IRQ_STATUS, 32'h0);
  expect_reg(REG_IRQ_ENABLE, 32'h0);
  expect_reg(REG_EVENT, 32'h0);
  expect_reg(REG_ERR_CODE, 32'h0);
  expect_reg(REG_ERR_INDEX, 32'h0);
  expect_reg(REG_ERR_ADDR_LO, 32'h0);
  expect_reg(REG_ERR_ADDR_HI, 32'h0);
  expect_reg(REG_CYCLE_LO, 32'h0);
  expect_reg(REG_CYCLE_HI, 32'h0);
  expect_reg(REG_MAC_BUSY_LO, 32'h0);
  expect_reg(REG_MAC_BUSY_HI, 32'h0);
  expect_reg(REG_STALL_LOAD, 32'h0);
  expect_reg(REG_STALL_STORE, 32'h0);
  expect_reg(REG_STALL_AR, 32'h0);
  expect_reg(REG_STALL_W, 32'h0);
  if (irq_done || irq_error) fail("interrupt pin high after reset");
endtask

// Reset, then start an APB read in the first cycle after reset ends
task automatic reset_then_access(input logic [APB_AW-1:0] addr, input logic [31:0] exp);
  logic [31:0] data;
  logic slverr;
  @(posedge clk);
  rst_n <= 1'b0;
  dma_busy <= 1'b0;
  dp_busy <= 1'b0;
  repeat (3) @(posedge clk);
  rst_n <= 1'b1;
  tb_prod = '0;
  fetched.delete();
  handed = 0;
  completions = 0;
  fetches = 0;
  clears = 0;
  apb_xfer(1'b0, addr, '0, '0, 1'b1, data, slverr);
  if (slverr) fail("PSLVERR on the first access after reset");
  expect_eq("first read after reset", data, exp);
endtask

// Register map, access types, PSLVERR and PSTRB

task automatic test_regs();
  logic [31:0] data;
  logic slverr;
  logic [APB_AW-1:0] bad[] = '{
      12'h034,
      12'h038,
      12'h03C,
      12'h070,
      12'h074,
      12'h0FC,
      12'h800,
      12'hFFC
  };
  logic [APB_AW-1:0] read_only[] = '{
      REG_ID,
      REG_STATUS,
      REG_CONS_IDX,
      REG_EVENT,
      REG_ERR_CODE,
      REG_ERR_INDEX,
      REG_ERR_ADDR_LO,
      REG_ERR_ADDR_HI,
      REG_CYCLE_LO,
      REG_CYCLE_HI,
      REG_MAC_BUSY_LO,
      REG_MAC_BUSY_HI,
      REG_STALL_LOAD,
      REG_STALL_STORE,
      REG_STALL_AR,
      REG_STALL_W
  };
  logic [31:0] read_only_reset[] = '{ID_VALUE, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};

  $display("regs: first access after reset and reset values");
  reset_then_access(REG_ID, ID_VALUE);
  check_reset_values();

  $display("regs: read-write fields");
  wr(REG_CTRL, 32'hFFFF_FFF1 & ~(CT_ABORT | CT_ERR_CLEAR | CT_CNT_CLEAR));
  expect_reg(REG_CTRL, CT_ENABLE);
  wr(REG_CTRL, 32'h0);
  expect_reg(REG_CTRL, 32'h0);
  wr(REG_RING_BASE_LO, 32'hFFFF_FFFF);
  expect_reg(REG_RING_BASE_LO, 32'hFFFF_FF80);
  wr(REG_RING_BASE_HI, 32'hFFFF_FFFF);
  expect_reg(REG_RING_BASE_HI, 32'h0000_00FF);
  wr(REG_RING_SIZE, 32'hFFFF_FFFF);
  expect_reg(REG_RING_SIZE, 32'd12);
  wr(REG_PROD_IDX, 32'hFFFF_FFFF);
  expect_reg(REG_PROD_IDX, 32'h0000_0FFF);
  wr(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
  expect_reg(REG_IRQ_ENABLE, 32'h7);
  wr(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  expect_reg(REG_IRQ_STATUS, 32'h0);
  if (irq_done || irq_error) fail("interrupt pin high with no status bit");

  $display("regs: ring size limits and index masking");
  for (int v = 13; v <= 15; v++) begin
    wr(REG_RING_SIZE, 32'(v));
    expect_reg(REG_RING_SIZE, 32'd12);
  end
  wr(REG_RING_SIZE, 32'd3);
  expect_reg(REG_RING_SIZE, 32'd3);
  wr(REG_PROD_IDX, 32'h0000_0FFD);
  expect_reg(REG_PROD_IDX, 32'h5);
  wr(REG_PROD_IDX, 32'h0);
  wr(REG_RING_SIZE, 32'd0);
  wr(REG_PROD_IDX, 32'h3);
  expect_reg(REG_PROD_IDX, 32'h0);
  wr(REG_RING_SIZE, 32'd12);

  $display("regs: events");
  wr(REG_EVENT_SET, 32'hFFFF_FFA5);
  expect_reg(REG_EVENT, 32'hA5);
  wr(REG_EVENT_CLR, 32'h0000_0105);
  expect_reg(REG_EVENT, 32'hA0);
  wr(REG_EVENT, 32'hFF);
  expect_reg(REG_EVENT, 32'hA0);
  wr(REG_EVENT_CLR, 32'hFF);
  expect_reg(REG_EVENT, 32'h00);

  $display("regs: read-only registers ignore writes");
  foreach (read_only[i]) begin
    wr(read_only[i], 32'hFFFF_FFFF);
    expect_reg(read_only[i], read_only_reset[i]);
  end
  apb_xfer(1'b0, REG_EVENT_SET, '0, '0, 1'b0, data, slverr);
  if (slverr) fail("PSLVERR on a read of EVENT_SET");
  apb_xfer(1'b0, REG_EVENT_CLR, '0, '0, 1'b0, data, slverr);
  if (slverr) fail("PSLVERR on a read of EVENT_CLR");

  $display("regs: unmapped addresses");
  wr(REG_RING_BASE_LO, 32'h1234_5680);
  foreach (bad[i]) begin
    apb_xfer(1'b0, bad[i], '0, '0, 1'b0, data, slverr);
    if (!slverr) fail($sformatf("no PSLVERR on a read of 0x%03h", bad[i]));
    expect_eq("unmapped read data", data, 0);
    apb_xfer(1'b1, bad[i], 32'hFFFF_FFFF, 4'hF, 1'b0, data, slverr);
    if (!slverr) fail($sformatf("no PSLVERR on a write of 0x%03h", bad[i]));
  end
  expect_reg(REG_RING_BASE_LO, 32'h1234_5680);
  expect_reg(REG_IRQ_ENABLE, 32'h7);
  expect_reg(REG_EVENT, 32'h0);
  expect_reg(REG_CTRL, 32'h0);
  expect_reg(REG_STATUS, 32'h0);

  $display("regs: byte address bits are ignored");
  for (int b = 1; b < 4; b++) expect_reg(REG_ID + APB_AW'(b), ID_VALUE);
  wr(REG_IRQ_ENABLE + 12'h1, 32'h5);
  expect_reg(REG_IRQ_ENABLE, 32'h5);

  $display("regs: byte strobes");
  wr(REG_RING_BASE_LO, 32'h0);
  wr(REG_RING_BASE_LO, 32'hAABB_CCDD, 4'b0100);
  expect_reg(REG_RING_BASE_LO, 32'h00BB_0000);
  wr(REG_RING_BASE_LO, 32'hAABB_CCFF, 4'b0001);
  expect_reg(REG_RING_BASE_LO, 32'h00BB_0080);
  wr(REG_RING_BASE_LO, 32'h1122_3344, 4'b1010);
  expect_reg(REG_RING_BASE_LO, 32'h11BB_3380);
  wr(REG_RING_BASE_HI, 32'h0000_0033, 4'b1110);
  expect_reg(REG_RING_BASE_HI, 32'h0000_00FF);
  wr(REG_PROD_IDX, 32'h0);
  wr(REG_PROD_IDX, 32'h0000_0A5C, 4'b0010);
  expect_reg(REG_PROD_IDX, 32'h0000_0A00);
  wr(REG_PROD_IDX, 32'h0000_005C, 4'b0001);
  expect_reg(REG_PROD_IDX, 32'h0000_0A5C);
  wr(REG_PROD_IDX, 32'h0, 4'b0001);
  expect_reg(REG_PROD_IDX, 32'h0000_0A00);
  wr(REG_PROD_IDX, 32'h0);
  wr(REG_RING_SIZE, 32'h3, 4'b1110);
  expect_reg(REG_RING_SIZE, 32'd12);
  wr(REG_IRQ_ENABLE, 32'h2, 4'b1110);
  expect_reg(REG_IRQ_ENABLE, 32'h5);
  wr(REG_CTRL, CT_ENABLE, 4'b1110);
  expect_reg(REG_CTRL, 32'h0);
  wr(REG_EVENT_SET, 32'h0000_FFFF, 4'b0010);
  expect_reg(REG_EVENT, 32'h0);
  wr(REG_EVENT_SET, 32'h0000_0011);
  wr(REG_EVENT_CLR, 32'h0000_00FF, 4'b1110);
  expect_reg(REG_EVENT, 32'h11);
  wr(REG_EVENT_CLR, 32'hFF);

  $display("regs: W1C and strobes on IRQ_STATUS");
  wr(REG_IRQ_ENABLE, 32'h7);
  wr(REG_CTRL, CT_ABORT);
  poll_reg(REG_IRQ_STATUS, IRQ_ABORT_DONE);
  if (!irq_done) fail("o_irq_done low with ABORT_DONE set and enabled");
  wr(REG_IRQ_STATUS, IRQ_ABORT_DONE, 4'b1110);
  expect_reg(REG_IRQ_STATUS, IRQ_ABORT_DONE);
  wr(REG_IRQ_ENABLE, 32'h3);
  wait_cycles(1);
  if (irq_done) fail("o_irq_done high with ABORT_DONE masked");
  wr(REG_IRQ_ENABLE, 32'h7);
  wr(REG_IRQ_STATUS, IRQ_DONE | IRQ_ERROR);
  expect_reg(REG_IRQ_STATUS, IRQ_ABORT_DONE);
  wr(REG_IRQ_STATUS, IRQ_ABORT_DONE);
  expect_reg(REG_IRQ_STATUS, 32'h0);
  wait_cycles(1);
  if (irq_done) fail("o_irq_done high after W1C");

  $display("regs: ring registers locked while enabled or busy");
  wr(REG_RING_BASE_LO, 32'h0000_0100);
  wr(REG_RING_BASE_HI, 32'h0000_0001);
  wr(REG_RING_SIZE, 32'd2);
  wr(REG_CTRL, CT_ENABLE);
  wr(REG_RING_BASE_LO, 32'h0000_0F00);
  wr(REG_RING_BASE_HI, 32'h0000_0002);
  wr(REG_RING_SIZE, 32'd5);
  expect_reg(REG_RING_BASE_LO, 32'h0000_0100);
  expect_reg(REG_RING_BASE_HI, 32'h0000_0001);
  expect_reg(REG_RING_SIZE, 32'd2);
  wr(REG_CTRL, 32'h0);
  dma_busy <= 1'b1;
  wait_cycles(3);
  expect_reg(REG_STATUS, ST_BUSY);
  wr(REG_RING_BASE_LO, 32'h0000_0F00);
  wr(REG_RING_SIZE, 32'd5);
  expect_reg(REG_RING_BASE_LO, 32'h0000_0100);
  expect_reg(REG_RING_SIZE, 32'd2);
  dma_busy <= 1'b0;
  wait_cycles(3);
  expect_reg(REG_STATUS, 32'h0);
  wr(REG_RING_BASE_LO, 32'h0000_0F00);
  wr(REG_RING_SIZE, 32'd5);
  expect_reg(REG_RING_BASE_LO, 32'h0000_0F00);
  expect_reg(REG_RING_SIZE, 32'd5);

  $display("regs: ERR_CLEAR outside a halt and PROD_IDX with ENABLE clear");
  wr(REG_CTRL, CT_ERR_CLEAR);
  expect_reg(REG_STATUS, 32'h0);
  expect_reg(REG_CTRL, 32'h0);
  wr(REG_PROD_IDX, 32'h3);
  expect_quiet(50, "with ENABLE clear");
  expect_reg(REG_CONS_IDX, 32'h0);
endtask

// Ring wrap, prefetch and completion interrupts

task automatic run_batches(input int total, input int entries);
  int left = total;
  int k;
  bit any_irq;
  while (left > 0) begin
    k = $urandom_range(1, (left < entries - 1) ? left : entries - 1);
    any_irq = 1'b0;
    for (int i = 0; i < k; i++) begin
      bit irq = ($urandom_range(0, 3) == 0);
      any_irq |= irq;
      push_desc(irq, 1'b0, 8'h0, 8'h0);
    end
    kick();
    poll_reg(REG_CONS_IDX, 32'(tb_prod));
    wait_cycles(2);
    expect_reg(REG_IRQ_STATUS, any_irq ? IRQ_DONE : 32'h0);
    if (irq_done !== any_irq) fail("o_irq_done does not follow DONE");
    wr(REG_IRQ_STATUS, IRQ_DONE);
    left -= k;
  end
endtask

task automatic test_ring();
  int sizes [] = '{1, 2, 3, 5};
  int total;
  int first;
  foreach (sizes[s]) begin
    $display("ring: %0d entries", 1 << sizes[s]);
    reset_dut();
    setup_ring(random_base(), sizes[s]);
    wr(REG_IRQ_ENABLE, IRQ_DONE);
    wr(REG_CTRL, CT_ENABLE);
    f_ready_pct = 70;
    t_ready_pct = 70;
    t_auto = 1'b1;
    total = 3 * (1 << sizes[s]) + 2;
    run_batches(total, 1 << sizes[s]);
    expect_eq("completions", completions, total);
    expect_eq("hand-overs", handed, total);
    expect_eq("fetches", fetches, total);

    // Long layers: the next entry must be fetched while the previous one runs
    if (sizes[s] >= 2) begin
      t_lat_min = 150;
      t_lat_max = 200;
      first = int'(tb_prod);
      for (int i = 0; i < (1 << sizes[s]) - 1; i++) push_desc(1'b0, 1'b0, 8'h0, 8'h0);
      kick();
      poll_reg(REG_CONS_IDX, 32'(tb_prod));
      for (int i = 0; i < (1 << sizes[s]) - 2; i++) begin
        idx_t a = next_idx(idx_t'(first), i);
        idx_t b = next_idx(idx_t'(first), i + 1);
        if (!(fetch_cnt[b] < done_cnt[a])) begin
          fail($sformatf("entry %0d fetched after entry %0d completed", b, a));
        end
      end
      t_lat_min = 1;
      t_lat_max = 40;
    end
    expect_reg(REG_STATUS, 32'h0);
  end

  $display("ring: one entry holds no descriptor");
  reset_dut();
  setup_ring(random_base(), 0);
  wr(REG_CTRL, CT_ENABLE);
  wr(REG_PROD_IDX, 32'h5);
  expect_reg(REG_PROD_IDX, 32'h0);
  expect_quiet(100, "with a one-entry ring");
endtask

// Fence and events

task automatic test_fence_event();
  logic [31:0] data;
  logic slverr;
  longint latency;
  longint set_at;
  reset_dut();
  setup_ring(random_base(), 4);
  wr(REG_CTRL, CT_ENABLE);
  t_auto = 1'b0;

  $display("fence_event: fence waits for every older descriptor");
  push_desc(1'b0, 1'b0, 8'h0, 8'h0);
  push_desc(1'b0, 1'b1, 8'h0, 8'h0);
  push_desc(1'b0, 1'b0, 8'h0, 8'h0);
  kick();
  wait_handed(1);
  wait_cycles(60);
  expect_eq("hand-overs before the fence opens", handed, 1);
  expect_reg(REG_STATUS, ST_BUSY | ST_FENCE_WAIT);
  complete_head();
  wait_handed(2);
  wait_handed(3);
  expect_eq("entries running without a fence", held.size(), 2);
  complete_head();
  complete_head();
  poll_reg(REG_CONS_IDX, 32'(tb_prod));

  $display("fence_event: wait, consume, keep other flags");
  wr(REG_EVENT_SET, 32'h80);
  push_desc(1'b0, 1'b0, 8'h05, 8'h0);
  kick();
  wait_cycles(60);
  expect_eq("hand-overs while waiting on events", handed, 3);
  expect_reg(REG_STATUS, ST_BUSY | ST_EVENT_WAIT);
  wr(REG_EVENT_SET, 32'h01);
  wait_cycles(30);
  expect_eq("hand-overs with one of two flags", handed, 3);
  wr(REG_EVENT_SET, 32'h04);
  @(negedge clk);
  set_at = apb_access_cnt;
  wait_handed(4);
  @(negedge clk);
  if (offer_cnt <= set_at) fail("descriptor started in the cycle of EVENT_SET");
  expect_reg(REG_EVENT, 32'h80);
  complete_head();

  $display("fence_event: completion sets its flags");
  push_desc(1'b0, 1'b0, 8'h0, 8'h30);
  kick();
  wait_handed(5);
  wait_cycles(10);
  expect_reg(REG_EVENT, 32'h80);
  complete_head();
  poll_reg(REG_CONS_IDX, 32'(tb_prod));
  expect_reg(REG_EVENT, 32'hB0);

  $display("fence_event: fence is checked before events");
  wr(REG_EVENT_CLR, 32'hFF);
  push_desc(1'b0, 1'b0, 8'h0, 8'h0);
  push_desc(1'b0, 1'b1, 8'h02, 8'h0);
  kick();
  wait_handed(6);
  wait_cycles(40);
  expect_reg(REG_STATUS, ST_BUSY | ST_FENCE_WAIT);
  complete_head();
  wait_cycles(40);
  expect_reg(REG_STATUS, ST_BUSY | ST_EVENT_WAIT);
  expect_eq("hand-overs before the event", handed, 6);
  wr(REG_EVENT_SET, 32'h02);
  wait_handed(7);
  expect_reg(REG_EVENT, 32'h00);
  complete_head();
  poll_reg(REG_CONS_IDX, 32'(tb_prod));

  $display("fence_event: EVENT_CLR in the cycle a completion sets the flag");
  wr(REG_EVENT_SET, 32'h05);
  push_desc(1'b0, 1'b0, 8'h0, 8'h0A);
  kick();
  wait_handed(8);
  wait_cycles(10);
  @(posedge clk);
  fork
    apb_xfer(1'b1, REG_EVENT_CLR, 32'h0F, 4'hF, 1'b1, data, slverr);
    begin
      @(posedge clk);
      complete_head();
    end
  join
  @(negedge clk);
  if (last_done_cnt != apb_access_cnt) fail("EVENT_CLR and completion not aligned");
  expect_reg(REG_EVENT, 32'h0A);
  wr(REG_EVENT_CLR, 32'hFF);

  $display("fence_event: W1C of DONE in the cycle a completion sets it");
  wr(REG_IRQ_ENABLE, IRQ_DONE);
  push_desc(1'b1, 1'b0, 8'h0, 8'h0);
  push_desc(1'b1, 1'b0, 8'h0, 8'h0);
  kick();
  wait_handed(10);
  complete_head();
  wait_cycles(2);
  expect_reg(REG_IRQ_STATUS, IRQ_DONE);
  @(posedge clk);
  fork
    apb_xfer(1'b1, REG_IRQ_STATUS, IRQ_DONE, 4'hF, 1'b1, data, slverr);
    begin
      @(posedge clk);
      complete_head();
    end
  join
  @(negedge clk);
  if (last_done_cnt != apb_access_cnt) fail("W1C and completion not aligned");
  expect_reg(REG_IRQ_STATUS, IRQ_DONE);
  if (!irq_done) fail("o_irq_done low after a set in the W1C cycle");
  wr(REG_IRQ_STATUS, IRQ_DONE);
  expect_reg(REG_IRQ_STATUS, 32'h0);
  wr(REG_IRQ_ENABLE, 32'h0);

  $display("fence_event: EVENT_SET in the cycle a descriptor consumes the flag");
  push_desc(1'b0, 1'b0, 8'h0, 8'h10);
  push_desc(1'b0, 1'b0, 8'h10, 8'h0);
  kick();
  wait_handed(11);
  poll_reg(REG_STATUS, ST_EVENT_WAIT, ST_EVENT_WAIT);
  complete_head();
  wait_handed(12);
  @(negedge clk);
  latency = offer_cnt - last_done_cnt;
  if (latency < 1) fail("descriptor started in the cycle its flag was set");
  expect_reg(REG_EVENT, 32'h00);
  complete_head();
  push_desc(1'b0, 1'b0, 8'h0, 8'h10);
  push_desc(1'b0, 1'b0, 8'h10, 8'h0);
  kick();
  wait_handed(13);
  poll_reg(REG_STATUS, ST_EVENT_WAIT, ST_EVENT_WAIT);
  @(posedge clk);
  fork
    begin
      @(posedge clk);
      complete_head();
    end
    begin
      repeat (int'(latency)) @(posedge clk);
      apb_xfer(1'b1, REG_EVENT_SET, 32'h10, 4'hF, 1'b1, data, slverr);
    end
  join
  wait_handed(14);
  @(negedge clk);
  if (offer_cnt != apb_access_cnt) begin
    fail($sformatf(
         "EVENT_SET at %0d and consumption at %0d not aligned (latency %0d, done %0d)",
         apb_access_cnt,
         offer_cnt,
         latency,
         last_done_cnt
         ));
  end
  expect_reg(REG_EVENT, 32'h10);
  complete_head();
  poll_reg(REG_CONS_IDX, 32'(tb_prod));
  expect_reg(REG_STATUS, 32'h0);
  $display("fence_event: flags of many descriptors in flight");
  wr(REG_EVENT_CLR, 32'hFF);
  for (int i = 0; i < 12; i++) push_desc(i == 11, 1'b0, 8'h0, 8'(i * 37 + 1));
  kick();
  wait_handed(handed + 8);
  wait_cycles(30);
  for (int i = 0; i < 12; i++) begin
    wr(REG_EVENT_CLR, 32'hFF);
    complete_head();
    wait_cycles(3);
    expect_reg(REG_EVENT, {24'h0, 8'(i * 37 + 1)});
    expect_reg(REG_IRQ_STATUS, (i == 11) ? IRQ_DONE : 32'h0);
    if (i < 11 && held.size() == 0) wait_handed(handed + 1);
  end
  poll_reg(REG_CONS_IDX, 32'(tb_prod));
  wr(REG_IRQ_STATUS, 32'h7);
  wr(REG_EVENT_CLR, 32'hFF);
endtask

// Counters

task automatic test_counters();
  int ones[5];
  logic [31:0] lo;
  logic [31:0] hi;
  logic [31:0] data;
  logic slverr;
  longint clear_at;
  logic [APB_AW-1:0] stall_regs[4] = '{REG_STALL_LOAD, REG_STALL_STORE, REG_STALL_AR, REG_STALL_W};
  reset_dut();

  $display("counters: CYCLE counts BUSY cycles");
  @(posedge clk);
  dma_busy <= 1'b1;
  repeat (37) @(posedge clk);
  dma_busy <= 1'b0;
  wait_cycles(4);
  expect_reg(REG_CYCLE_LO, 32'd37);
  expect_reg(REG_CYCLE_HI, 32'd0);
  dp_busy <= 1'b1;
  repeat (5) @(posedge clk);
  dp_busy <= 1'b0;
  wait_cycles(4);
  expect_reg(REG_CYCLE_LO, 32'd42);

  $display("counters: MAC_BUSY and stall inputs");
  wr(REG_CTRL, CT_CNT_CLEAR);
  expect_reg(REG_CYCLE_LO, 32'd0);
  ones = '{0, 0, 0, 0, 0};
  for (int c = 0; c < 300; c++) begin
    logic [4:0] bits;
    @(posedge clk);
    bits = 5'($urandom);
    mac_busy <= bits[0];
    stall_load <= bits[1];
    stall_store <= bits[2];
    stall_ar <= bits[3];
    stall_w <= bits[4];
    for (int b = 0; b < 5; b++) ones[b] += bits[b];
  end
  @(posedge clk);
  {mac_busy, stall_load, stall_store, stall_ar, stall_w} <= '0;
  wait_cycles(3);
  expect_reg(REG_MAC_BUSY_LO, 32'(ones[0]));
  expect_reg(REG_MAC_BUSY_HI, 32'h0);
  for (int s = 0; s < 4; s++) expect_reg(stall_regs[s], 32'(ones[s+1]));

  $display("counters: CNT_CLEAR wins over increments in its cycle");
  @(posedge clk);
  {mac_busy, stall_load, stall_store, stall_ar, stall_w} <= '1;
  wait_cycles(20);
  wr(REG_CTRL, CT_CNT_CLEAR);
  @(negedge clk);
  clear_at = apb_access_cnt;
  wait_cycles($urandom_range(3, 20));
  {mac_busy, stall_load, stall_store, stall_ar, stall_w} <= '0;
  wait_cycles(3);
  expect_reg(REG_MAC_BUSY_LO, 32'(count_after(mac_high, clear_at)));
  for (int s = 0; s < 4; s++) expect_reg(stall_regs[s], 32'(count_after(stall_high[s], clear_at)));

  $display("counters: a read returns the value of its setup cycle");
  wr(REG_CTRL, CT_CNT_CLEAR);
  @(negedge clk);
  clear_at = apb_access_cnt;
  fork
    begin
      repeat (80) begin
        @(posedge clk);
        mac_busy   <= 1'($urandom);
        stall_load <= 1'($urandom);
      end
      @(posedge clk);
      mac_busy   <= 1'b0;
      stall_load <= 1'b0;
    end
    begin
      for (int r = 0; r < 12; r++) begin
        longint setup_at;
        if (r % 2 == 0) begin
          rd(REG_MAC_BUSY_LO, data);
          @(negedge clk);
          setup_at = apb_access_cnt - 1;
          expect_eq($sformatf("MAC_BUSY_LO read with setup in cycle %0d", setup_at), data,
                    count_between(mac_high, clear_at, setup_at));
        end else begin
          rd(REG_STALL_LOAD, data);
          @(negedge clk);
          setup_at = apb_access_cnt - 1;
          expect_eq($sformatf("STALL_LOAD read with setup in cycle %0d", setup_at), data,
                    count_between(stall_high[0], clear_at, setup_at));
        end
      end
    end
  join
  wait_cycles(3);

  $display("counters: LO read captures HI");
  rd(REG_MAC_BUSY_LO, lo);
  @(posedge clk);
  mac_busy <= 1'b1;
  wait_cycles(5);
  mac_busy <= 1'b0;
  rd(REG_MAC_BUSY_HI, hi);
  expect_eq("HI after a LO read", hi, 0);
  wr(REG_CTRL, CT_CNT_CLEAR);
  for (int s = 0; s < 4; s++) expect_reg(stall_regs[s], 32'h0);
  expect_reg(REG_MAC_BUSY_LO, 32'h0);
  expect_reg(REG_MAC_BUSY_HI, 32'h0);
  expect_reg(REG_CYCLE_LO, 32'h0);
endtask

// Errors

task automatic wait_halt();
  poll_reg(REG_STATUS, ST_HALTED, ST_HALTED);
endtask

task automatic abort_and_wait();
  int clears_before = clears;
  wr(REG_IRQ_STATUS, IRQ_ABORT_DONE);
  wr(REG_CTRL, CT_ENABLE | CT_ABORT);
  poll_reg(REG_IRQ_STATUS, IRQ_ABORT_DONE, IRQ_ABORT_DONE);
  expect_reg(REG_STATUS, 32'h0);
  expect_reg(REG_CONS_IDX, 32'(tb_prod));
  wait_cycles(2);
  expect_eq("clear pulses at the end of an abort", clears - clears_before, 1);
  wr(REG_IRQ_STATUS, IRQ_ABORT_DONE);
endtask

task automatic test_errors();
  addr_t a_first;
  addr_t a_second;
  addr_t a_other;
  int clears_before;
  int base_handed;
  idx_t head;
  reset_dut();
  setup_ring(random_base(), 4);
  wr(REG_IRQ_ENABLE, 32'h7);
  wr(REG_CTRL, CT_ENABLE);
  t_auto = 1'b0;

  $display("errors: read error on a younger descriptor, older ones complete");
  push_desc(1'b1, 1'b0, 8'h0, 8'h0);
  push_desc(1'b1, 1'b0, 8'h0, 8'h0);
  push_desc(1'b0, 1'b0, 8'h0, 8'h0);
  push_desc(1'b0, 1'b0, 8'h0, 8'h0);
  push_desc(1'b0, 1'b0, 8'h0, 8'h0);
  kick();
  wait_handed(3);
  wait_cycles(20);
  a_first = {8'($urandom), 32'($urandom)} & ~40'h1F;
  dma_error(ERR_RD_SLVERR, 2, a_first);
  wait_cycles(3);
  if (!drop_valid || drop_idx != 2) fail("drop does not name entry 2");
  expect_quiet(30, "after an error");
  expect_reg(REG_STATUS, 32'h0, ST_HALTED);
  wr(REG_CTRL, CT_ENABLE | CT_ERR_CLEAR);
  wait_cycles(3);
  if (!drop_valid || drop_idx != 2) fail("ERR_CLEAR before the halt was not ignored");
  expect_quiet(20, "after ERR_CLEAR before the halt");
  complete_head();
  complete_head();
  poll_reg(REG_CONS_IDX, 32'h2);
  expect_reg(REG_IRQ_STATUS, IRQ_DONE);
  wait_cycles(20);
  expect_reg(REG_STATUS, 32'h0, ST_HALTED);
  clears_before = clears;
  drain_held(1'b1);
  wait_halt();
  wait_cycles(2);
  expect_reg(REG_STATUS, ST_HALTED);
  expect_reg(REG_CONS_IDX, 32'h2);
  expect_reg(REG_IRQ_STATUS, IRQ_DONE | IRQ_ERROR);
  if (!irq_error) fail("o_irq_error low in a halt");
  expect_eq("clear pulses at the halt", clears - clears_before, 1);
  expect_error(ERR_RD_SLVERR, 8'h0, 2, a_first);
  expect_quiet(50, "while halted");
  wr(REG_IRQ_STATUS, IRQ_DONE | IRQ_ERROR);
  wait_cycles(1);
  if (irq_error || irq_done) fail("interrupt pins high after W1C");

  $display("errors: ERR_CLEAR resumes at CONS_IDX with the rewritten entry");
  put_desc(2, make_desc(1'b1, 1'b0, 8'h0, 8'h0));
  t_auto = 1'b1;
  wr(REG_CTRL, CT_ENABLE | CT_ERR_CLEAR);
  poll_reg(REG_CONS_IDX, 32'(tb_prod));
  if (fetched[2] !== ring_mem[entry_addr(2)]) fail("entry 2 not fetched again");
  expect_reg(REG_STATUS, 32'h0);
  expect_reg(REG_IRQ_STATUS, IRQ_DONE);
  expect_error(ERR_RD_SLVERR, 8'h0, 2, a_first);
  wr(REG_IRQ_STATUS, IRQ_DONE);
  t_auto = 1'b0;
  wait_cycles(5);

  $display("errors: younger error, then an older one replaces it");
  base_handed = handed;
  for (int i = 0; i < 5; i++) push_desc(1'b0, 1'b0, 8'h0, 8'h0);
  kick();
  wait_handed(base_handed + 3);
  head = held[0].idx;
  a_other = {8'($urandom), 32'($urandom)} & ~40'h1F;
  a_first = {8'($urandom), 32'($urandom)} & ~40'h1F;
  a_second = {8'($urandom), 32'($urandom)} & ~40'h1F;
  dma_error(ERR_WR_DECERR, next_idx(head, 2), a_other);
  wait_cycles(3);
  if (!drop_valid || drop_idx != next_idx(head, 2)) fail("drop does not name the younger entry");
  expect_error(ERR_WR_DECERR, 8'h0, next_idx(head, 2), a_other);
  dma_error(ERR_RD_DECERR, next_idx(head, 1), a_first);
  wait_cycles(3);
  if (!drop_valid || drop_idx != next_idx(head, 1)) fail("drop did not move to the older entry");
  dma_error(ERR_WR_SLVERR, next_idx(head, 1), a_second);
  dma_error(ERR_RD_SLVERR, next_idx(head, 2), a_second);
  wait_cycles(3);
  expect_error(ERR_RD_DECERR, 8'h0, next_idx(head, 1), a_first);
  complete_head();
  drain_held(1'b0);
  wait_halt();
  expect_reg(REG_CONS_IDX, 32'(next_idx(head, 1)));
  expect_error(ERR_RD_DECERR, 8'h0, next_idx(head, 1), a_first);

  $display("errors: ABORT from a halt discards the rest");
  abort_and_wait();
  expect_quiet(50, "after an abort from a halt");
  expect_error(ERR_RD_DECERR, 8'h0, next_idx(head, 1), a_first);

  $display("errors: DMA error and invalid descriptor in one cycle, DMA one older");
  base_handed = handed;
  for (int i = 0; i < 4; i++) push_desc(1'b0, 1'b0, 8'h0, 8'h0);
  kick();
  wait_handed(base_handed + 3);
  head = held[0].idx;
  a_first = {8'($urandom), 32'($urandom)} & ~40'h1F;
  fork
    invalid(next_idx(head, 2), INV_BLOCKS);
    dma_error(ERR_RD_SLVERR, next_idx(head, 1), a_first);
  join
  forget(next_idx(head, 2));
  complete_head();
  drain_held(1'b0);
  wait_halt();
  expect_error(ERR_RD_SLVERR, 8'h0, next_idx(head, 1), a_first);
  abort_and_wait();

  $display("errors: DMA error and invalid descriptor in one cycle, invalid one older");
  base_handed = handed;
  for (int i = 0; i < 4; i++) push_desc(1'b0, 1'b0, 8'h0, 8'h0);
  kick();
  wait_handed(base_handed + 3);
  head = held[0].idx;
  fork
    invalid(head, INV_POOL);
    dma_error(ERR_WR_SLVERR, next_idx(head, 1), a_first);
  join
  forget(head);
  drain_held(1'b0);
  wait_halt();
  expect_reg(REG_CONS_IDX, 32'(head));
  expect_error(ERR_INVALID, INV_POOL, head, entry_addr(head));
  abort_and_wait();

  $display("errors: fetch error on the prefetch while the previous one runs");
  push_desc(1'b1, 1'b0, 8'h0, 8'h0);
  push_desc(1'b0, 1'b0, 8'h0, 8'h0);
  f_err_idx   = int'(next_idx(tb_prod, -1));
  f_err_count = 1;
  f_err_code  = ERR_FETCH_DEC;
  base_handed = handed;
  kick();
  wait_handed(base_handed + 1);
  head = held[0].idx;
  wait_cycles(80);
  if (f_err_count != 0) fail("fetch error not injected");
  expect_eq("hand-overs after a fetch error", handed, base_handed + 1);
  expect_reg(REG_STATUS, 32'h0, ST_HALTED);
  complete_head();
  wait_halt();
  expect_reg(REG_CONS_IDX, 32'(next_idx(head, 1)));
  expect_reg(REG_IRQ_STATUS, IRQ_DONE | IRQ_ERROR);
  expect_error(ERR_FETCH_DEC, 8'h0, next_idx(head, 1), entry_addr(next_idx(head, 1)));
  wr(REG_IRQ_STATUS, 32'h7);
  f_err_idx = -1;
  t_auto = 1'b1;
  wr(REG_CTRL, CT_ENABLE | CT_ERR_CLEAR);
  poll_reg(REG_CONS_IDX, 32'(tb_prod));
  t_auto = 1'b0;
  wait_cycles(5);

  $display("errors: offer withdrawn when an older descriptor fails");
  push_desc(1'b0, 1'b0, 8'h0, 8'h0);
  push_desc(1'b0, 1'b0, 8'h0, 8'h0);
  base_handed = handed;
  kick();
  wait_handed(base_handed + 1);
  t_ready_pct = 0;
  while (!desc_valid) @(posedge clk);
  head = held[0].idx;
  fork
    dma_error(ERR_RD_SLVERR, head, a_first);
    begin
      // Ready from the first cycle in which the drop is visible
      @(posedge clk);
      @(negedge clk);
      t_ready_pct = 100;
    end
  join
  wait_cycles(20);
  expect_eq("hand-overs after the older descriptor failed", handed, base_handed + 1);
  drain_held(1'b0);
  wait_halt();
  expect_error(ERR_RD_SLVERR, 8'h0, head, a_first);
  abort_and_wait();

  $display("errors: invalid descriptor");
  push_desc(1'b0, 1'b0, 8'h0, 8'h0);
  base_handed = handed;
  kick();
  wait_handed(base_handed + 1);
  head = held[0].idx;
  invalid(head, INV_PITCH);
  forget(head);
  wait_halt();
  expect_error(ERR_INVALID, INV_PITCH, head, entry_addr(head));
  t_auto = 1'b1;
  wr(REG_CTRL, CT_ENABLE | CT_ERR_CLEAR);
  poll_reg(REG_CONS_IDX, 32'(tb_prod));
  t_auto = 1'b0;
  wait_cycles(5);

  $display("errors: completion and error of one descriptor in one cycle");
  push_desc(1'b1, 1'b0, 8'h0, 8'h0);
  push_desc(1'b0, 1'b0, 8'h0, 8'h0);
  wr(REG_IRQ_STATUS, 32'h7);
  base_handed = handed;
  kick();
  wait_handed(base_handed + 1);
  head = held[0].idx;
  a_first = {8'($urandom), 32'($urandom)} & ~40'h1F;
  fork
    complete_head();
    dma_error(ERR_WR_SLVERR, head, a_first);
  join
  drain_held(1'b0);
  wait_halt();
  expect_reg(REG_CONS_IDX, 32'(head));
  expect_reg(REG_IRQ_STATUS, IRQ_ERROR);
  expect_error(ERR_WR_SLVERR, 8'h0, head, a_first);
  abort_and_wait();

  $display("errors: completion of an older descriptor with an error on a younger one");
  push_desc(1'b1, 1'b0, 8'h0, 8'h0);
  push_desc(1'b0, 1'b0, 8'h0, 8'h0);
  wr(REG_IRQ_STATUS, 32'h7);
  base_handed = handed;
  kick();
  wait_handed(base_handed + 2);
  head = held[0].idx;
  fork
    complete_head();
    dma_error(ERR_RD_DECERR, next_idx(head, 1), a_first);
  join
  drain_held(1'b0);
  wait_halt();
  expect_reg(REG_CONS_IDX, 32'(next_idx(head, 1)));
  expect_reg(REG_IRQ_STATUS, IRQ_DONE | IRQ_ERROR);
  abort_and_wait();
endtask

// Abort

task automatic test_abort();
  longint latency;
  logic [31:0] data;
  logic slverr;
  int clears_before;
  int fetches_before;
  reset_dut();
  setup_ring(random_base(), 4);
  wr(REG_IRQ_ENABLE, 32'h7);
  wr(REG_CTRL, CT_ENABLE);
  t_auto = 1'b0;

  $display("abort: fetch in flight");
  f_lat_min = 150;
  f_lat_max = 150;
  push_desc(1'b1, 1'b0, 8'h0, 8'h0);
  push_desc(1'b0, 1'b0, 8'h0, 8'h0);
  push_desc(1'b0, 1'b0, 8'h0, 8'h0);
  kick();
  wait_handed(1);
  while (fetches < 2) @(posedge clk);
  clears_before = clears;
  wr(REG_CTRL, CT_ENABLE | CT_ABORT);
  expect_reg(REG_STATUS, ST_BUSY | ST_ABORTING);
  if (!abort) fail("o_abort low while aborting");
  drain_held(1'b1);
  poll_reg(REG_IRQ_STATUS, IRQ_ABORT_DONE);
  if (!irq_done) fail("o_irq_done low after an abort");
  if (!(clear_cnt > last_beat_cnt)) fail("clear before the fetch in flight drained");
  expect_eq("hand-overs during an abort", handed, 1);
  expect_eq("clear pulses", clears - clears_before, 1);
  expect_reg(REG_CONS_IDX, 32'(tb_prod));
  expect_reg(REG_STATUS, 32'h0);
  if (abort) fail("o_abort high after the abort");
  wr(REG_IRQ_STATUS, IRQ_ABORT_DONE);

  $display("abort: engine runs the next descriptor");
  f_lat_min = 4;
  f_lat_max = 30;
  t_auto = 1'b1;
  push_desc(1'b0, 1'b0, 8'h0, 8'h0);
  kick();
  poll_reg(REG_CONS_IDX, 32'(tb_prod));
  t_auto = 1'b0;
  wait_cycles(5);

  $display("abort: in the cycle a descriptor completes");
  wr(REG_EVENT_CLR, 32'hFF);
  push_desc(1'b1, 1'b0, 8'h0, 8'h40);
  push_desc(1'b1, 1'b0, 8'h0, 8'h20);
  kick();
  wait_handed(handed + 2);
  wr(REG_IRQ_STATUS, 32'h7);
  @(posedge clk);
  fork
    apb_xfer(1'b1, REG_CTRL, CT_ENABLE | CT_ABORT, 4'hF, 1'b1, data, slverr);
    begin
      @(posedge clk);
      complete_head();
    end
  join
  @(negedge clk);
  if (last_done_cnt != apb_access_cnt) fail("ABORT and completion not aligned");
  complete_head();
  poll_reg(REG_IRQ_STATUS, IRQ_ABORT_DONE, IRQ_ABORT_DONE);
  expect_reg(REG_IRQ_STATUS, IRQ_DONE | IRQ_ABORT_DONE);
  expect_reg(REG_EVENT, 32'h40);
  expect_reg(REG_CONS_IDX, 32'(tb_prod));
  wr(REG_IRQ_STATUS, 32'h7);

  $display("abort: repeated ABORT and PROD_IDX written during an abort");
  push_desc(1'b0, 1'b0, 8'h0, 8'h0);
  push_desc(1'b0, 1'b0, 8'h0, 8'h0);
  kick();
  wait_handed(handed + 1);
  dp_busy <= 1'b1;
  clears_before = clears;
  wr(REG_CTRL, CT_ENABLE | CT_ABORT);
  wait_cycles(10);
  wr(REG_CTRL, CT_ENABLE | CT_ABORT);
  push_desc(1'b0, 1'b0, 8'h0, 8'h0);
  push_desc(1'b0, 1'b0, 8'h0, 8'h0);
  kick();
  wait_cycles(20);
  expect_reg(REG_STATUS, ST_BUSY | ST_ABORTING);
  drain_held(1'b0);
  wait_cycles(10);
  expect_reg(REG_STATUS, ST_BUSY | ST_ABORTING);
  fetches_before = fetches;
  dp_busy <= 1'b0;
  poll_reg(REG_IRQ_STATUS, IRQ_ABORT_DONE);
  wait_cycles(50);
  expect_eq("clear pulses for two ABORT writes", clears - clears_before, 1);
  expect_eq("fetches of entries queued during the abort", fetches, fetches_before);
  expect_reg(REG_CONS_IDX, 32'(tb_prod));
  expect_reg(REG_PROD_IDX, 32'(tb_prod));
  expect_reg(REG_STATUS, 32'h0);
  wr(REG_IRQ_STATUS, 32'h7);

  $display("abort: PROD_IDX written in the cycle the abort ends");
  for (int replay = 0; replay < 2; replay++) begin
    push_desc(1'b0, 1'b0, 8'h0, 8'h0);
    kick();
    wait_handed(handed + 1);
    dp_busy <= 1'b1;
    wr(REG_CTRL, CT_ENABLE | CT_ABORT);
    drain_held(1'b0);
    wait_cycles(10);
    if (replay == 0) begin
      // Measure the cycles from idle to the end of the abort
      @(posedge clk);
      dp_busy <= 1'b0;
      poll_reg(REG_IRQ_STATUS, IRQ_ABORT_DONE, IRQ_ABORT_DONE);
      latency = last_abort_cnt - dp_free_cnt;
    end else begin
      push_desc(1'b0, 1'b0, 8'h0, 8'h0);
      @(posedge clk);
      fork
        begin
          @(posedge clk);
          dp_busy <= 1'b0;
        end
        begin
          repeat (int'(latency)) @(posedge clk);
          apb_xfer(1'b1, REG_PROD_IDX, 32'(tb_prod), 4'hF, 1'b1, data, slverr);
        end
      join
      @(negedge clk);
      if (apb_access_cnt != last_abort_cnt) fail("PROD_IDX write and abort end not aligned");
      poll_reg(REG_IRQ_STATUS, IRQ_ABORT_DONE, IRQ_ABORT_DONE);
    end
    wait_cycles(20);
    expect_reg(REG_PROD_IDX, 32'(tb_prod));
    expect_reg(REG_CONS_IDX, 32'(tb_prod));
    expect_reg(REG_STATUS, 32'h0);
    wr(REG_IRQ_STATUS, 32'h7);
  end

  $display("abort: request not yet accepted is withdrawn");
  f_ready_pct = 0;
  push_desc(1'b0, 1'b0, 8'h0, 8'h0);
  kick();
  while (!fetch_valid) @(posedge clk);
  fetches_before = fetches;
  fork
    wr(REG_CTRL, CT_ENABLE | CT_ABORT);
    begin
      // Ready from the first aborting cycle on
      repeat (2) @(posedge clk);
      @(negedge clk);
      f_ready_pct = 100;
    end
  join
  poll_reg(REG_IRQ_STATUS, IRQ_ABORT_DONE);
  wait_cycles(20);
  expect_eq("fetches accepted after ABORT", fetches, fetches_before);
  expect_reg(REG_CONS_IDX, 32'(tb_prod));
  wr(REG_IRQ_STATUS, 32'h7);

  $display("abort: while idle");
  wr(REG_CTRL, CT_ENABLE | CT_ABORT);
  poll_reg(REG_IRQ_STATUS, IRQ_ABORT_DONE);
  wr(REG_IRQ_STATUS, 32'h7);
  t_auto = 1'b1;
  push_desc(1'b1, 1'b0, 8'h0, 8'h0);
  kick();
  poll_reg(REG_CONS_IDX, 32'(tb_prod));
  poll_reg(REG_IRQ_STATUS, IRQ_DONE);
endtask

// Reset in mid-traffic

task automatic test_reset();
  for (int round = 0; round < 4; round++) begin
    $display("reset: round %0d", round);
    setup_ring(random_base(), 3);
    wr(REG_IRQ_ENABLE, 32'h7);
    wr(REG_CTRL, CT_ENABLE);
    t_auto = (round != 2);
    f_lat_min = 4;
    f_lat_max = 60;
    for (int i = 0; i < 6; i++) push_desc(1'($urandom), 1'($urandom), 8'h0, 8'h0);
    kick();
    if (round == 2) begin
      // Halted on an error when the reset comes
      wait_handed(1);
      invalid(held[0].idx, INV_SIZE);
      forget(held[0].idx);
      drain_held(1'b0);
      wait_halt();
    end else if (round == 3) begin
      // Aborting when the reset comes
      wait_cycles($urandom_range(10, 100));
      dp_busy <= 1'b1;
      wr(REG_CTRL, CT_ENABLE | CT_ABORT);
      wait_cycles(5);
    end else begin
      wait_cycles($urandom_range(20, 300));
    end
    reset_then_access(REG_CONS_IDX, 32'h0);
    t_auto = 1'b1;
    check_reset_values();
    setup_ring(random_base(), 3);
    wr(REG_CTRL, CT_ENABLE);
    for (int i = 0; i < 5; i++) push_desc(1'b0, 1'b0, 8'h0, 8'h0);
    kick();
    poll_reg(REG_CONS_IDX, 32'(tb_prod));
    expect_eq("completions after reset", completions, 5);
    reset_dut();
  end
endtask

// Random traffic

task automatic test_random();
  int total;
  bit batch_irq;
  logic [31:0] status;
  logic [31:0] irq;
  logic [31:0] cons;
  logic [7:0] wait_mask;
  int log2_size;
  log2_size = $urandom_range(2, 5);
  setup_ring(random_base(), log2_size);
  wr(REG_CTRL, CT_ENABLE);
  f_ready_pct = $urandom_range(30, 100);
  t_ready_pct = $urandom_range(30, 100);
  f_lat_min = 1;
  f_lat_max = $urandom_range(5, 200);
  t_lat_max = $urandom_range(5, 300);
  total = 0;
  $display("random: %0d entries, fetch ready %0d%%, tiler ready %0d%%", 1 << log2_size,
           f_ready_pct, t_ready_pct);
  for (int batch = 0; batch < 12; batch++) begin
    int k = $urandom_range(1, (1 << log2_size) - 1);
    batch_irq = 1'b0;
    for (int i = 0; i < k; i++) begin
      bit irq = 1'($urandom);
      batch_irq |= irq;
      wait_mask = ($urandom_range(0, 3) == 0) ? 8'($urandom) : 8'h0;
      push_desc(irq, ($urandom_range(0, 3) == 0), wait_mask, 8'($urandom));
    end
    total += k;
    kick();
    // Release any event wait from software, as a host would
    do begin
      rd(REG_STATUS, status);
      if ((status & ST_EVENT_WAIT) != 0) begin
        raw_t raw = ring_mem[entry_addr(expect_any?idx_t'(0) : expect_next)];
        wr(REG_EVENT_SET, 32'(raw[3*32+16+:8]));
      end
      rd(REG_CONS_IDX, cons);
    end while (cons != 32'(tb_prod));
    wait_cycles(2);
    rd(REG_IRQ_STATUS, irq);
    expect_eq("DONE after a batch", irq & IRQ_DONE, batch_irq ? IRQ_DONE : 0);
    wr(REG_IRQ_STATUS, IRQ_DONE);
    $display("random: batch %0d done, %0d entries so far", batch, total);
  end
  expect_eq("completions", completions, total);
  expect_eq("hand-overs", handed, total);
  wait_cycles(5);
  expect_reg(REG_STATUS, 32'h0);
endtask

// Random traffic with errors

task automatic test_random_errors();
  int log2_size;
  int k;
  int injected;
  int errors_wanted;
  idx_t head;
  idx_t target;
  idx_t best_idx;
  int best_age;
  logic [3:0] best_code;
  logic [7:0] best_check;
  addr_t best_addr;
  logic [31:0] status;
  log2_size = $urandom_range(3, 5);
  setup_ring(random_base(), log2_size);
  wr(REG_CTRL, CT_ENABLE);
  f_ready_pct = $urandom_range(50, 100);
  t_ready_pct = $urandom_range(50, 100);
  t_lat_min   = 20;
  t_lat_max   = 200;
  $display("random_errors: %0d entries", 1 << log2_size);
  for (int round = 0; round < 10; round++) begin
    t_done_dropped = 1'($urandom);
    k = $urandom_range(2, (1 << log2_size) - 1);
    for (int i = 0; i < k; i++) push_desc(1'($urandom), ($urandom_range(0, 5) == 0), 8'h0, 8'h0);
    kick();
    wait_cycles($urandom_range(10, 150));

    // Inject one to three errors on running descriptors, in random order
    injected = 0;
    best_age = 1 << 30;
    errors_wanted = $urandom_range(1, 3);
    for (int e = 0; e < errors_wanted; e++) begin
      int pick = -1;
      foreach (held[i]) begin
        if (held[i].done_at > cnt + 4 && !is_dropped(
                held[i].idx
            ) && $urandom_range(
                0, 1
            ) == 1) begin
          pick = i;
        end
      end
      if (pick < 0) continue;
      target = held[pick].idx;
      if (injected == 0) head = held[0].idx;
      if (int'((target - head) & tb_mask) < best_age) begin
        best_age = int'((target - head) & tb_mask);
        best_idx = target;
        if ($urandom_range(0, 3) == 0) begin
          best_code  = ERR_INVALID;
          best_check = 8'($urandom_range(1, 13));
          best_addr  = entry_addr(target);
          forget(target);
          invalid(target, inval_e'(best_check));
        end else begin
          best_code  = 4'($urandom_range(1, 4));
          best_check = 8'h0;
          best_addr  = {8'($urandom), 32'($urandom)} & ~40'h1F;
          dma_error(err_code_e'(best_code), target, best_addr);
        end
      end else begin
        dma_error(err_code_e'($urandom_range(1, 4)), target, {8'($urandom), 32'($urandom)});
      end
      injected++;
      wait_cycles($urandom_range(1, 10));
    end

    if (injected == 0) begin
      poll_reg(REG_CONS_IDX, 32'(tb_prod));
      $display("random_errors: round %0d without errors", round);
      continue;
    end
    wait_halt();
    expect_reg(REG_CONS_IDX, 32'(best_idx));
    expect_error(best_code, best_check, best_idx, best_addr);
    expect_reg(REG_IRQ_STATUS, IRQ_ERROR, IRQ_ERROR);
    wr(REG_IRQ_STATUS, 32'h7);
    if ($urandom_range(0, 1) == 1) begin
      $display("random_errors: round %0d, %0d errors, halt at %0d, resume", round, injected,
               best_idx);
      wr(REG_CTRL, CT_ENABLE | CT_ERR_CLEAR);
      poll_reg(REG_CONS_IDX, 32'(tb_prod));
    end else begin
      $display("random_errors: round %0d, %0d errors, halt at %0d, abort", round, injected,
               best_idx);
      abort_and_wait();
    end
    rd(REG_STATUS, status);
    expect_eq("STATUS after the round", status, 0);
  end
endtask

// Writes of CTRL.ENABLE

task automatic test_enable();
  int base_handed;
  int fetches_before;
  idx_t head;
  idx_t start;
  longint enable_at;
  reset_dut();
  setup_ring(random_base(), 4);
  wr(REG_IRQ_ENABLE, 32'h7);
  wr(REG_CTRL, CT_ENABLE);
  t_auto = 1'b0;

  $display("enable: CNT_CLEAR without ENABLE clears ENABLE");
  wr(REG_CTRL, CT_CNT_CLEAR);
  expect_reg(REG_CTRL, 32'h0);
  push_desc(1'b0, 1'b0, 8'h0, 8'h0);
  kick();
  expect_quiet(60, "after CNT_CLEAR without ENABLE");
  expect_reg(REG_CONS_IDX, 32'h0);
  wr(REG_CTRL, CT_ENABLE | CT_CNT_CLEAR);
  expect_reg(REG_CTRL, CT_ENABLE);
  wait_handed(1);
  complete_head();
  poll_reg(REG_CONS_IDX, 32'(tb_prod));

  $display("enable: a write without byte 0 leaves ENABLE");
  wr(REG_CTRL, 32'h0, 4'b1110);
  expect_reg(REG_CTRL, CT_ENABLE);

  $display("enable: ABORT without ENABLE clears ENABLE");
  wr(REG_CTRL, CT_ABORT);
  poll_reg(REG_IRQ_STATUS, IRQ_ABORT_DONE, IRQ_ABORT_DONE);
  wr(REG_IRQ_STATUS, 32'h7);
  expect_reg(REG_CTRL, 32'h0);
  push_desc(1'b0, 1'b0, 8'h0, 8'h0);
  kick();
  expect_quiet(60, "after ABORT without ENABLE");

  $display("enable: ERR_CLEAR outside a halt without ENABLE keeps ENABLE clear");
  wr(REG_CTRL, CT_ERR_CLEAR);
  expect_reg(REG_CTRL, 32'h0);
  expect_quiet(60, "after ERR_CLEAR without ENABLE");
  wr(REG_CTRL, CT_ENABLE);
  wait_handed(2);
  complete_head();
  poll_reg(REG_CONS_IDX, 32'(tb_prod));

  $display("enable: ERR_CLEAR without ENABLE leaves the halt but fetches nothing");
  push_desc(1'b0, 1'b0, 8'h0, 8'h0);
  push_desc(1'b0, 1'b0, 8'h0, 8'h0);
  base_handed = handed;
  kick();
  wait_handed(base_handed + 1);
  head = held[0].idx;
  invalid(head, INV_STRIP);
  forget(head);
  drain_held(1'b0);
  wait_halt();
  expect_error(ERR_INVALID, INV_STRIP, head, entry_addr(head));
  wr(REG_IRQ_STATUS, 32'h7);
  fetches_before = fetches;
  base_handed = handed;
  wr(REG_CTRL, CT_ERR_CLEAR);
  expect_reg(REG_CTRL, 32'h0);
  expect_reg(REG_STATUS, 32'h0);
  expect_quiet(60, "after ERR_CLEAR without ENABLE");
  expect_reg(REG_CONS_IDX, 32'(head));
  enable_at = cnt;
  wr(REG_CTRL, CT_ENABLE);
  wait_handed(base_handed + 2);
  if (fetch_cnt[head] <= enable_at) fail("failing entry not fetched again");
  expect_eq("fetches after ENABLE", fetches, fetches_before + 2);
  complete_head();
  complete_head();
  poll_reg(REG_CONS_IDX, 32'(tb_prod));
  expect_reg(REG_STATUS, 32'h0);

  $display("enable: ENABLE cleared while a fetch is in flight");
  f_lat_min = 150;
  f_lat_max = 150;
  start = tb_prod;
  for (int i = 0; i < 4; i++) push_desc(1'b0, 1'b0, 8'h0, 8'h0);
  fetches_before = fetches;
  base_handed = handed;
  kick();
  while (fetches < fetches_before + 2) @(posedge clk);
  wr(REG_CTRL, 32'h0);
  if (!fetch_q.size()) fail("the second fetch ended before ENABLE was cleared");
  expect_reg(REG_CTRL, 32'h0);
  wait_handed(base_handed + 2);
  expect_quiet(400, "with ENABLE clear");
  expect_eq("fetches with ENABLE clear", fetches, fetches_before + 2);
  expect_reg(REG_STATUS, ST_BUSY, ST_BUSY | ST_HALTED | ST_ABORTING);
  complete_head();
  complete_head();
  poll_reg(REG_CONS_IDX, 32'(next_idx(start, 2)));
  expect_quiet(100, "with ENABLE clear and nothing running");
  expect_reg(REG_STATUS, 32'h0);

  $display("enable: setting ENABLE again fetches the rest");
  f_lat_min = 4;
  f_lat_max = 30;
  wr(REG_CTRL, CT_ENABLE);
  wait_handed(base_handed + 4);
  complete_head();
  complete_head();
  poll_reg(REG_CONS_IDX, 32'(tb_prod));
  expect_eq("fetches of the four entries", fetches, fetches_before + 4);
  expect_reg(REG_STATUS, 32'h0);
endtask

// ABORT and ERR_CLEAR against errors and halts

// Value of o_abort in each cycle of the APB accesses since the last clear, setup and access phases in turn
logic apb_abort_log[$];
bit apb_abort_logging = 1'b0;

always @(posedge clk) begin
  if (psel && apb_abort_logging) apb_abort_log.push_back(abort);
end

// Fail one descriptor on a read error, drain the rest and wait for the halt
task automatic halt_on_error(input int count, output idx_t head, output addr_t addr);
  int base_handed = handed;
  for (int i = 0; i < count; i++) push_desc(1'b0, 1'b0, 8'h0, 8'h0);
  kick();
  wait_handed(base_handed + 1);
  head = held[0].idx;
  addr = {8'($urandom), 32'($urandom)} & ~40'h1F;
  dma_error(ERR_RD_DECERR, head, addr);
  drain_held(1'b0);
  wait_halt();
  expect_error(ERR_RD_DECERR, 8'h0, head, addr);
  wr(REG_IRQ_STATUS, 32'h7);
endtask

// The end of an abort that discarded every queued entry, with the recorded error kept
task automatic expect_discarded(input int fetches_before, input int handed_before,
                                input logic [3:0] code, input idx_t idx, input addr_t addr);
  poll_reg(REG_IRQ_STATUS, IRQ_ABORT_DONE, IRQ_ABORT_DONE);
  wait_cycles(20);
  expect_reg(REG_STATUS, 32'h0);
  expect_reg(REG_CONS_IDX, 32'(tb_prod));
  expect_reg(REG_IRQ_STATUS, IRQ_ABORT_DONE);
  if (irq_error) fail("o_irq_error high after the abort");
  expect_eq("fetches during the abort", fetches, fetches_before);
  expect_eq("hand-overs during the abort", handed, handed_before);
  expect_error(code, 8'h0, idx, addr);
  wr(REG_IRQ_STATUS, 32'h7);
endtask

task automatic test_abort_meet();
  logic [31:0] data;
  logic [31:0] status;
  logic slverr;
  int fetches_before;
  int handed_before;
  idx_t head;
  idx_t younger;
  addr_t a_first;
  addr_t a_other;
  reset_dut();
  setup_ring(random_base(), 4);
  wr(REG_IRQ_ENABLE, 32'h7);
  wr(REG_CTRL, CT_ENABLE);
  t_auto = 1'b0;

  $display("abort_meet: ABORT and ERR_CLEAR in one write during a halt, back to back");
  halt_on_error(3, head, a_first);
  fetches_before = fetches;
  handed_before  = handed;
  @(negedge clk);
  apb_abort_log.delete();
  apb_abort_logging = 1'b1;
  apb_xfer(1'b1, REG_CTRL, CT_ENABLE | CT_ABORT | CT_ERR_CLEAR, 4'hF, 1'b0, data, slverr);
  apb_xfer(1'b0, REG_STATUS, '0, '0, 1'b1, status, slverr);
  @(negedge clk);
  apb_abort_logging = 1'b0;
  if (apb_abort_log.size() != 4) fail("access phases of the back-to-back pair not logged");
  else if (apb_abort_log[2]) begin
    expect_eq("STATUS.HALTED and ABORTING after ABORT with ERR_CLEAR",
              status & (ST_HALTED | ST_ABORTING), ST_HALTED | ST_ABORTING);
  end else begin
    $display("abort_meet: the abort had ended before the STATUS read");
  end
  expect_discarded(fetches_before, handed_before, ERR_RD_DECERR, head, a_first);

  $display("abort_meet: ABORT and ERR_CLEAR in one write during a halt, abort held open");
  halt_on_error(3, head, a_first);
  fetches_before = fetches;
  handed_before  = handed;
  // Hold the datapath busy so that the abort stays open while STATUS is read
  dp_busy <= 1'b1;
  wr(REG_CTRL, CT_ENABLE | CT_ABORT | CT_ERR_CLEAR);
  wait_cycles(10);
  expect_reg(REG_STATUS, ST_HALTED | ST_ABORTING, ~ST_BUSY);
  if (!abort) fail("o_abort low while aborting");
  expect_quiet(50, "while the abort runs");
  expect_reg(REG_STATUS, ST_HALTED | ST_ABORTING, ~ST_BUSY);
  dp_busy <= 1'b0;
  expect_discarded(fetches_before, handed_before, ERR_RD_DECERR, head, a_first);

  $display("abort_meet: ERR_CLEAR during an abort from a halt, abort held open");
  halt_on_error(4, head, a_first);
  fetches_before = fetches;
  handed_before  = handed;
  dp_busy <= 1'b1;
  wr(REG_CTRL, CT_ENABLE | CT_ABORT);
  wait_cycles(10);
  expect_reg(REG_STATUS, ST_HALTED | ST_ABORTING, ~ST_BUSY);
  wr(REG_CTRL, CT_ENABLE | CT_ERR_CLEAR);
  expect_reg(REG_STATUS, ST_ABORTING, ~ST_BUSY);
  expect_quiet(50, "after ERR_CLEAR during an abort");
  expect_reg(REG_STATUS, ST_ABORTING, ~ST_BUSY);
  dp_busy <= 1'b0;
  expect_discarded(fetches_before, handed_before, ERR_RD_DECERR, head, a_first);

  $display("abort_meet: ERR_CLEAR during an abort from a halt, back to back");
  halt_on_error(4, head, a_first);
  fetches_before = fetches;
  handed_before  = handed;
  @(negedge clk);
  apb_abort_log.delete();
  apb_abort_logging = 1'b1;
  apb_xfer(1'b1, REG_CTRL, CT_ENABLE | CT_ABORT, 4'hF, 1'b0, data, slverr);
  apb_xfer(1'b1, REG_CTRL, CT_ENABLE | CT_ERR_CLEAR, 4'hF, 1'b1, data, slverr);
  apb_xfer(1'b0, REG_STATUS, '0, '0, 1'b1, status, slverr);
  @(negedge clk);
  apb_abort_logging = 1'b0;
  if (apb_abort_log.size() != 6) fail("access phases of the back-to-back writes not logged");
  else if (apb_abort_log[3]) begin
    expect_eq("STATUS.HALTED after ERR_CLEAR during the abort", status & ST_HALTED, 0);
    if (apb_abort_log[4])
      expect_eq("STATUS.ABORTING after ERR_CLEAR", status & ST_ABORTING, ST_ABORTING);
  end else begin
    $display("abort_meet: the abort had ended before ERR_CLEAR");
  end
  expect_discarded(fetches_before, handed_before, ERR_RD_DECERR, head, a_first);

  $display("abort_meet: ABORT after an error is recorded, before the halt");
  for (int i = 0; i < 4; i++) push_desc(i == 0, 1'b0, 8'h0, 8'h0);
  handed_before = handed;
  kick();
  wait_handed(handed_before + 4);
  head = held[0].idx;
  younger = next_idx(head, 1);
  a_first = {8'($urandom), 32'($urandom)} & ~40'h1F;
  a_other = {8'($urandom), 32'($urandom)} & ~40'h1F;
  dma_error(ERR_WR_DECERR, younger, a_first);
  wait_cycles(5);
  expect_reg(REG_STATUS, 32'h0, ST_HALTED);
  expect_error(ERR_WR_DECERR, 8'h0, younger, a_first);
  fetches_before = fetches;
  handed_before  = handed;
  dp_busy <= 1'b1;
  wr(REG_CTRL, CT_ENABLE | CT_ABORT);
  expect_reg(REG_STATUS, ST_ABORTING, ST_ABORTING | ST_HALTED);

  $display("abort_meet: errors of draining bursts during the abort are not recorded");
  dma_error(ERR_RD_SLVERR, head, a_other);
  wait_cycles(3);
  dma_error(ERR_WR_SLVERR, next_idx(head, 2), a_other);
  wait_cycles(3);
  expect_error(ERR_WR_DECERR, 8'h0, younger, a_first);
  // The oldest entry reports done while it drains, which must not complete it
  drain_held(1'b1);
  wait_cycles(20);
  expect_reg(REG_STATUS, ST_ABORTING, ST_ABORTING | ST_HALTED);
  dp_busy <= 1'b0;
  expect_discarded(fetches_before, handed_before, ERR_WR_DECERR, younger, a_first);

  $display("abort_meet: the engine runs the next descriptor");
  t_auto = 1'b1;
  push_desc(1'b1, 1'b0, 8'h0, 8'h0);
  kick();
  poll_reg(REG_CONS_IDX, 32'(tb_prod));
  poll_reg(REG_IRQ_STATUS, IRQ_DONE);
  expect_error(ERR_WR_DECERR, 8'h0, younger, a_first);
endtask
