// Scratchpad unit testbench

module tb_pnp_spad;
  import pnp_pkg::*;

  localparam int unsigned VPW_BASE = ITX_PORTS;
  localparam int unsigned VPR_BASE = VPW_BASE + VPU_WR_PORTS;
  localparam int unsigned DMW_BASE = VPR_BASE + VPU_RD_PORTS;
  localparam int unsigned DMR_BASE = DMW_BASE + DMA_WR_PORTS;
  localparam int unsigned REQS = DMR_BASE + DMA_RD_PORTS;
  localparam int unsigned SPAD_WORDS = SPAD_BANKS * SPAD_LINES;
  localparam int unsigned WBUF_WORDS = 2 * WBUF_HALF_WORDS;
  localparam int unsigned PBUF_WORDS = 2 * PBUF_HALF_WORDS;
  localparam int unsigned WAIT_BOUND = SPAD_AGE_MAX + REQS - 1;
  localparam int unsigned RET_SLOTS = 4;
  localparam int unsigned HALF_PERIOD = 5;
  localparam int unsigned CYCLES = 24000;
  localparam int unsigned WATCHDOG = 60000;
  localparam int unsigned STARVE_LIMIT = 2000;

  typedef enum int {
    PHASE_SPREAD,
    PHASE_HOT,
    PHASE_CONFLICT
  } phase_e;

  logic clk;
  logic rst_n;

  logic [ITX_PORTS-1:0] itx_valid;
  spad_addr_t [ITX_PORTS-1:0] itx_addr;
  logic [ITX_PORTS-1:0] itx_gnt;
  spad_word_t [ITX_PORTS-1:0] itx_rdata;
  logic [ITX_PORTS-1:0] itx_rvalid;
  logic [VPU_WR_PORTS-1:0] vpw_valid;
  spad_addr_t [VPU_WR_PORTS-1:0] vpw_addr;
  spad_word_t [VPU_WR_PORTS-1:0] vpw_data;
  logic [VPU_WR_PORTS-1:0] vpw_gnt;
  logic [VPU_RD_PORTS-1:0] vpr_valid;
  spad_addr_t [VPU_RD_PORTS-1:0] vpr_addr;
  logic [VPU_RD_PORTS-1:0] vpr_gnt;
  spad_word_t [VPU_RD_PORTS-1:0] vpr_rdata;
  logic [VPU_RD_PORTS-1:0] vpr_rvalid;
  logic [DMA_WR_PORTS-1:0] dmw_valid;
  spad_addr_t [DMA_WR_PORTS-1:0] dmw_addr;
  spad_word_t [DMA_WR_PORTS-1:0] dmw_data;
  logic [DMA_WR_PORTS-1:0] dmw_gnt;
  logic [DMA_RD_PORTS-1:0] dmr_valid;
  spad_addr_t [DMA_RD_PORTS-1:0] dmr_addr;
  logic [DMA_RD_PORTS-1:0] dmr_gnt;
  spad_word_t [DMA_RD_PORTS-1:0] dmr_rdata;
  logic [DMA_RD_PORTS-1:0] dmr_rvalid;
  logic wbw_valid;
  wbuf_addr_t wbw_addr;
  wbuf_word_t wbw_data;
  logic wbr_valid;
  wbuf_addr_t wbr_addr;
  wbuf_word_t [1:0] wbr_rdata;
  logic wbr_rvalid;
  logic pbw_valid;
  pbuf_addr_t pbw_addr;
  pbuf_word_t pbw_data;
  logic pbr_valid;
  pbuf_addr_t pbr_addr;
  pbuf_word_t pbr_rdata;
  logic pbr_rvalid;

  pnp_spad dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_itx_valid (itx_valid),
      .i_itx_addr  (itx_addr),
      .o_itx_gnt   (itx_gnt),
      .o_itx_rdata (itx_rdata),
      .o_itx_rvalid(itx_rvalid),
      .i_vpw_valid (vpw_valid),
      .i_vpw_addr  (vpw_addr),
      .i_vpw_data  (vpw_data),
      .o_vpw_gnt   (vpw_gnt),
      .i_vpr_valid (vpr_valid),
      .i_vpr_addr  (vpr_addr),
      .o_vpr_gnt   (vpr_gnt),
      .o_vpr_rdata (vpr_rdata),
      .o_vpr_rvalid(vpr_rvalid),
      .i_dmw_valid (dmw_valid),
      .i_dmw_addr  (dmw_addr),
      .i_dmw_data  (dmw_data),
      .o_dmw_gnt   (dmw_gnt),
      .i_dmr_valid (dmr_valid),
      .i_dmr_addr  (dmr_addr),
      .o_dmr_gnt   (dmr_gnt),
      .o_dmr_rdata (dmr_rdata),
      .o_dmr_rvalid(dmr_rvalid),
      .i_wbw_valid (wbw_valid),
      .i_wbw_addr  (wbw_addr),
      .i_wbw_data  (wbw_data),
      .i_wbr_valid (wbr_valid),
      .i_wbr_addr  (wbr_addr),
      .o_wbr_rdata (wbr_rdata),
      .o_wbr_rvalid(wbr_rvalid),
      .i_pbw_valid (pbw_valid),
      .i_pbw_addr  (pbw_addr),
      .i_pbw_data  (pbw_data),
      .i_pbr_valid (pbr_valid),
      .i_pbr_addr  (pbr_addr),
      .o_pbr_rdata (pbr_rdata),
      .o_pbr_rvalid(pbr_rvalid)
  );

  // Reference memories, with a flag per word once its content is known
  spad_word_t sp_mem[SPAD_WORDS];
  bit sp_known[SPAD_WORDS];
  int sp_wcycle[SPAD_WORDS];
  wbuf_word_t wb_mem[WBUF_WORDS];
  bit wb_known[WBUF_WORDS];
  int wb_wcycle[WBUF_WORDS];
  pbuf_word_t pb_mem[PBUF_WORDS];
  bit pb_known[PBUF_WORDS];
  int pb_wcycle[PBUF_WORDS];

  // Requester lanes as driven
  bit lane_valid[REQS];
  spad_addr_t lane_addr[REQS];
  spad_word_t lane_data[REQS];
  int lane_age[REQS];
  int lane_prob[REQS];

  // Reads due back, by lane and cycle slot
  bit ret_due[REQS][RET_SLOTS];
  bit ret_known[REQS][RET_SLOTS];
  spad_word_t ret_word[REQS][RET_SLOTS];
  bit wb_due[RET_SLOTS];
  bit [1:0] wb_due_known[RET_SLOTS];
  wbuf_word_t wb_due_word[RET_SLOTS][2];
  bit pb_due[RET_SLOTS];
  bit pb_due_known[RET_SLOTS];
  pbuf_word_t pb_due_word[RET_SLOTS];

  int cycle;
  int errors;
  int data_checks;
  int spad_grants;
  int spad_writes;
  int aged_wins;
  int itx_aged_wins;
  int max_wait;
  int itx_max_wait;
  int wbuf_checks;
  int pbuf_checks;
  int resets_done;
  int reset_at;
  int reset_len;
  bit in_reset;
  phase_e phase;
  int phase_left;
  spad_addr_t pool_base;
  int pool_words;
  logic [3:0] hot_bank[2];
  logic wb_read_half;

  function automatic bit is_writer(int l);
    return ((l >= VPW_BASE) && (l < VPR_BASE)) || ((l >= DMW_BASE) && (l < DMR_BASE));
  endfunction

  function automatic bit is_itx(int l);
    return l < ITX_PORTS;
  endfunction

  function automatic spad_word_t random_word();
    spad_word_t w;
    for (int i = 0; i < SPAD_WW / 32; i++) begin
      w[i*32+:32] = $urandom();
    end
    return w;
  endfunction

  function automatic wbuf_word_t random_wide();
    wbuf_word_t w;
    for (int i = 0; i < WBUF_WW / 32; i++) begin
      w[i*32+:32] = $urandom();
    end
    return w;
  endfunction

  task automatic fail(string what);
    errors++;
    $display("TEST FAILED: cycle %0d: %s", cycle, what);
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $finish;
    end
  endtask

  // Pick an address for a new request in the current phase
  function automatic spad_addr_t pick_addr();
    spad_addr_t a;
    case (phase)
      PHASE_HOT: begin
        a = pool_base + spad_addr_t'($urandom_range(pool_words - 1));
        a[3:0] = hot_bank[$urandom_range(1)];
      end
      PHASE_CONFLICT: begin
        a = pool_base + spad_addr_t'($urandom_range(pool_words - 1));
        a[3:0] = hot_bank[0] + 4'($urandom_range(3));
      end
      default: begin
        if ($urandom_range(99) < 3) begin
          a = spad_addr_t'($urandom());
        end else begin
          a = pool_base + spad_addr_t'($urandom_range(pool_words - 1));
        end
      end
    endcase
    return a;
  endfunction

  task automatic new_phase();
    phase = phase_e'($urandom_range(2));
    phase_left = 200 + $urandom_range(1500);
    pool_base = spad_addr_t'($urandom());
    pool_words = 64 << $urandom_range(4);
    hot_bank[0] = 4'($urandom());
    hot_bank[1] = 4'($urandom());
    for (int l = 0; l < REQS; l++) begin
      case (phase)
        PHASE_HOT: lane_prob[l] = 60 + $urandom_range(40);
        PHASE_CONFLICT: lane_prob[l] = is_itx(l) ? 90 : 30 + $urandom_range(70);
        default: lane_prob[l] = 10 + $urandom_range(70);
      endcase
    end
    $display("cycle %0d: phase %s for %0d cycles, pool %0d words at %0d", cycle, phase.name(),
             phase_left, pool_words, pool_base);
  endtask

  // Drive the requests of the next cycle
  task automatic drive();
    for (int l = 0; l < REQS; l++) begin
      if (in_reset) begin
        lane_valid[l] = 1'b0;
      end else if (!lane_valid[l] && ($urandom_range(99) < lane_prob[l])) begin
        lane_valid[l] = 1'b1;
        lane_addr[l]  = pick_addr();
        lane_data[l]  = is_writer(l) ? random_word() : '0;
      end
    end
    for (int l = 0; l < ITX_PORTS; l++) begin
      itx_valid[l] = lane_valid[l];
      itx_addr[l]  = lane_addr[l];
    end
    for (int l = 0; l < VPU_WR_PORTS; l++) begin
      vpw_valid[l] = lane_valid[VPW_BASE+l];
      vpw_addr[l]  = lane_addr[VPW_BASE+l];
      vpw_data[l]  = lane_data[VPW_BASE+l];
    end
    for (int l = 0; l < VPU_RD_PORTS; l++) begin
      vpr_valid[l] = lane_valid[VPR_BASE+l];
      vpr_addr[l]  = lane_addr[VPR_BASE+l];
    end
    for (int l = 0; l < DMA_WR_PORTS; l++) begin
      dmw_valid[l] = lane_valid[DMW_BASE+l];
      dmw_addr[l]  = lane_addr[DMW_BASE+l];
      dmw_data[l]  = lane_data[DMW_BASE+l];
    end
    for (int l = 0; l < DMA_RD_PORTS; l++) begin
      dmr_valid[l] = lane_valid[DMR_BASE+l];
      dmr_addr[l]  = lane_addr[DMR_BASE+l];
    end

    // Weight buffer: the DMA writes the half that is not being read
    if ($urandom_range(99) < 2) begin
      wb_read_half = !wb_read_half;
    end
    wbr_valid = !in_reset && ($urandom_range(99) < 50);
    wbr_addr  = {wb_read_half, 12'($urandom_range(63) + (($urandom_range(3) == 0) ? 4032 : 0))};
    if ($urandom_range(99) < 10) begin
      wbr_addr[11:0] = ($urandom_range(1) == 0) ? '1 : 12'($urandom());
    end
    wbw_valid = !in_reset && ($urandom_range(99) < 50);
    wbw_addr  = {!wb_read_half, 12'($urandom_range(63) + (($urandom_range(3) == 0) ? 4032 : 0))};
    wbw_data  = random_wide();
    if (!wbr_valid && ($urandom_range(99) < 20)) begin
      wbw_addr[12] = wb_read_half;
    end

    // Parameter buffer: the same ownership rule on its halves
    pbr_valid = !in_reset && ($urandom_range(99) < 50);
    pbr_addr  = {wb_read_half, 7'($urandom_range(15))};
    pbw_valid = !in_reset && ($urandom_range(99) < 50);
    pbw_addr  = {!wb_read_half, 7'($urandom_range(15))};
    pbw_data  = random_wide();
  endtask

  function automatic bit lane_gnt(int l);
    if (l < VPW_BASE) return itx_gnt[l];
    if (l < VPR_BASE) return vpw_gnt[l-VPW_BASE];
    if (l < DMW_BASE) return vpr_gnt[l-VPR_BASE];
    if (l < DMR_BASE) return dmw_gnt[l-DMW_BASE];
    return dmr_gnt[l-DMR_BASE];
  endfunction

  function automatic bit lane_rvalid(int l);
    if (l < VPW_BASE) return itx_rvalid[l];
    if ((l >= VPR_BASE) && (l < DMW_BASE)) return vpr_rvalid[l-VPR_BASE];
    if (l >= DMR_BASE) return dmr_rvalid[l-DMR_BASE];
    return 1'b0;
  endfunction

  function automatic spad_word_t lane_rdata(int l);
    if (l < VPW_BASE) return itx_rdata[l];
    if ((l >= VPR_BASE) && (l < DMW_BASE)) return vpr_rdata[l-VPR_BASE];
    return dmr_rdata[l-DMR_BASE];
  endfunction

  // Rank of a lane at its bank: aged lanes of any requester, input transform, others
  function automatic int rank(int l);
    if (lane_age[l] >= SPAD_AGE_MAX) return 2000 + lane_age[l];
    if (is_itx(l)) return 1000 + lane_age[l];
    return lane_age[l];
  endfunction

  // Check the grants of this cycle against the arbitration rules
  task automatic check_grants();
    int winner[SPAD_BANKS];
    int slot;
    for (int b = 0; b < SPAD_BANKS; b++) begin
      winner[b] = -1;
    end
    for (int l = 0; l < REQS; l++) begin
      if (lane_valid[l]) begin
        int b = int'(lane_addr[l][3:0]);
        if ((winner[b] < 0) || (rank(l) > rank(winner[b]))) begin
          winner[b] = l;
        end
      end
    end
    slot = (cycle + SPAD_RD_LAT) % RET_SLOTS;
    for (int l = 0; l < REQS; l++) begin
      bit expect_gnt;
      int b = int'(lane_addr[l][3:0]);
      expect_gnt = lane_valid[l] && (winner[b] == l);
      if (lane_gnt(l) !== expect_gnt) begin
        fail($sformatf(
             "lane %0d grant %b, expected %b (bank %0d, age %0d, winner %0d)",
             l,
             lane_gnt(
                 l
             ),
             expect_gnt,
             b,
             lane_age[l],
             winner[b]
             ));
      end
    end
    for (int l = 0; l < REQS; l++) begin
      if (!lane_valid[l]) begin
        lane_age[l] = 0;
        continue;
      end
      if (!lane_gnt(l)) begin
        lane_age[l]++;
        if (lane_age[l] > WAIT_BOUND) begin
          fail($sformatf("lane %0d lost %0d cycles in a row", l, lane_age[l]));
        end
        if (lane_age[l] > STARVE_LIMIT) begin
          fail($sformatf("lane %0d starved", l));
        end
        continue;
      end
      spad_grants++;
      if (lane_age[l] >= SPAD_AGE_MAX) begin
        if (is_itx(l)) begin
          itx_aged_wins++;
        end else begin
          aged_wins++;
        end
      end
      if (is_itx(l) && (lane_age[l] > itx_max_wait)) begin
        itx_max_wait = lane_age[l];
      end
      if (!is_itx(l) && (lane_age[l] > max_wait)) begin
        max_wait = lane_age[l];
      end
      if (is_writer(l)) begin
        sp_mem[lane_addr[l]] = lane_data[l];
        sp_known[lane_addr[l]] = 1'b1;
        sp_wcycle[lane_addr[l]] = cycle;
        spad_writes++;
      end else begin
        ret_due[l][slot]   = 1'b1;
        ret_known[l][slot] = sp_known[lane_addr[l]];
        ret_word[l][slot]  = sp_mem[lane_addr[l]];
      end
      lane_age[l]   = 0;
      lane_valid[l] = 1'b0;
    end
  endtask

  // Check the read data due in this cycle
  task automatic check_returns();
    int slot;
    slot = cycle % RET_SLOTS;
    for (int l = 0; l < REQS; l++) begin
      if (is_writer(l)) begin
        continue;
      end
      if (lane_rvalid(l) !== ret_due[l][slot]) begin
        fail($sformatf("lane %0d rvalid %b, expected %b", l, lane_rvalid(l), ret_due[l][slot]));
      end else if (ret_due[l][slot] && ret_known[l][slot]) begin
        data_checks++;
        if (lane_rdata(l) !== ret_word[l][slot]) begin
          fail($sformatf("lane %0d read %h, expected %h", l, lane_rdata(l), ret_word[l][slot]));
        end
      end
      ret_due[l][slot] = 1'b0;
    end

    if (wbr_rvalid !== wb_due[slot]) begin
      fail($sformatf("weight rvalid %b, expected %b", wbr_rvalid, wb_due[slot]));
    end else if (wb_due[slot]) begin
      for (int w = 0; w < 2; w++) begin
        if (wb_due_known[slot][w]) begin
          wbuf_checks++;
          if (wbr_rdata[w] !== wb_due_word[slot][w]) begin
            fail($sformatf(
                 "weight word %0d read %h, expected %h", w, wbr_rdata[w], wb_due_word[slot][w]));
          end
        end
      end
    end
    wb_due[slot] = 1'b0;

    if (pbr_rvalid !== pb_due[slot]) begin
      fail($sformatf("parameter rvalid %b, expected %b", pbr_rvalid, pb_due[slot]));
    end else if (pb_due[slot] && pb_due_known[slot]) begin
      pbuf_checks++;
      if (pbr_rdata !== pb_due_word[slot]) begin
        fail($sformatf("parameter read %h, expected %h", pbr_rdata, pb_due_word[slot]));
      end
    end
    pb_due[slot] = 1'b0;
  endtask

  // Record weight and parameter accesses of this cycle
  task automatic track_buffers();
    int slot;
    slot = (cycle + WBUF_RD_LAT) % RET_SLOTS;
    if (wbr_valid) begin
      int a0 = int'(wbr_addr);
      int a1 = int'({wbr_addr[12], wbr_addr[11:0] + 12'd1});
      wb_due[slot] = 1'b1;
      wb_due_known[slot] = {wb_known[a1], wb_known[a0]};
      wb_due_word[slot][0] = wb_mem[a0];
      wb_due_word[slot][1] = wb_mem[a1];
    end
    if (wbw_valid) begin
      wb_mem[wbw_addr] = wbw_data;
      wb_known[wbw_addr] = 1'b1;
      wb_wcycle[wbw_addr] = cycle;
    end
    slot = (cycle + PBUF_RD_LAT) % RET_SLOTS;
    if (pbr_valid) begin
      pb_due[slot] = 1'b1;
      pb_due_known[slot] = pb_known[pbr_addr];
      pb_due_word[slot] = pb_mem[pbr_addr];
    end
    if (pbw_valid) begin
      pb_mem[pbw_addr] = pbw_data;
      pb_known[pbw_addr] = 1'b1;
      pb_wcycle[pbw_addr] = cycle;
    end
  endtask

  // Forget writes that a reset may have cut off, and reads in flight
  task automatic forget_recent();
    for (int a = 0; a < SPAD_WORDS; a++) begin
      if (sp_known[a] && (sp_wcycle[a] >= cycle - 2)) sp_known[a] = 1'b0;
    end
    for (int a = 0; a < WBUF_WORDS; a++) begin
      if (wb_known[a] && (wb_wcycle[a] >= cycle - 2)) wb_known[a] = 1'b0;
    end
    for (int a = 0; a < PBUF_WORDS; a++) begin
      if (pb_known[a] && (pb_wcycle[a] >= cycle - 2)) pb_known[a] = 1'b0;
    end
    for (int s = 0; s < RET_SLOTS; s++) begin
      for (int l = 0; l < REQS; l++) begin
        ret_due[l][s] = 1'b0;
      end
      wb_due[s] = 1'b0;
      pb_due[s] = 1'b0;
    end
    for (int l = 0; l < REQS; l++) begin
      lane_age[l] = 0;
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED: watchdog expired after %0d cycles", WATCHDOG);
    $finish;
  end

  initial begin
    errors = 0;
    data_checks = 0;
    spad_grants = 0;
    spad_writes = 0;
    aged_wins = 0;
    itx_aged_wins = 0;
    max_wait = 0;
    itx_max_wait = 0;
    wbuf_checks = 0;
    pbuf_checks = 0;
    resets_done = 0;
    cycle = 0;
    wb_read_half = 1'b0;
    for (int l = 0; l < REQS; l++) begin
      lane_valid[l] = 1'b0;
      lane_age[l]   = 0;
      for (int s = 0; s < RET_SLOTS; s++) begin
        ret_due[l][s] = 1'b0;
      end
    end
    for (int s = 0; s < RET_SLOTS; s++) begin
      wb_due[s] = 1'b0;
      pb_due[s] = 1'b0;
    end
    reset_at  = 2000 + $urandom_range(CYCLES - 4000);
    reset_len = 1 + $urandom_range(4);
    $display("spad test: %0d cycles, reset in traffic at cycle %0d for %0d cycles", CYCLES,
             reset_at, reset_len);

    // Hold reset with the ports idle
    rst_n = 1'b0;
    in_reset = 1'b1;
    new_phase();
    drive();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    in_reset = 1'b1;

    while (cycle < CYCLES) begin
      // Leave or enter reset at this cycle
      if (cycle == 2) begin
        rst_n = 1'b1;
        in_reset = 1'b0;
      end
      if (cycle == reset_at) begin
        $display("cycle %0d: reset asserted in traffic", cycle);
        rst_n = 1'b0;
        in_reset = 1'b1;
        forget_recent();
      end
      if (cycle == reset_at + reset_len) begin
        $display("cycle %0d: reset released, requests start at once", cycle);
        rst_n = 1'b1;
        in_reset = 1'b0;
        resets_done++;
      end
      if (--phase_left <= 0) begin
        new_phase();
      end
      drive();

      // Check just before the rising edge
      #(HALF_PERIOD - 1);
      if (in_reset && (cycle > reset_at)) begin
        if ((|itx_rvalid) || (|vpr_rvalid) || (|dmr_rvalid) || wbr_rvalid || pbr_rvalid) begin
          fail("read data returned during reset");
        end
        for (int l = 0; l < REQS; l++) begin
          lane_age[l] = 0;
        end
      end else if (!in_reset) begin
        check_returns();
        check_grants();
        track_buffers();
      end
      if (cycle % 4000 == 0) begin
        $display("cycle %0d: %0d grants, %0d writes, %0d data checks, %0d aged wins", cycle,
                 spad_grants, spad_writes, data_checks, aged_wins);
      end
      @(negedge clk);
      cycle++;
    end

    $display(
        "spad test: %0d grants, %0d writes, %0d data checks, %0d weight and %0d parameter checks",
        spad_grants, spad_writes, data_checks, wbuf_checks, pbuf_checks);
    $display("spad test: %0d wins by aged lanes of other requesters, %0d by the input transform",
             aged_wins, itx_aged_wins);
    $display(
        "spad test: longest wait %0d cycles for the input transform, %0d for the others (bound %0d)",
        itx_max_wait, max_wait, WAIT_BOUND);
    if ((data_checks < 1000) || (aged_wins < 10) || (itx_aged_wins < 10) || (wbuf_checks < 1000)
        || (pbuf_checks < 1000) || (resets_done != 1)) begin
      fail("too little traffic was checked");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
