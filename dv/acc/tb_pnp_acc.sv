// Accumulator testbench

module tb_pnp_acc;
  import pnp_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam longint ACC_MOD = 64'sd1 <<< ACC_W;
  localparam longint XF_MOD = 64'sd1 <<< (ACC_W + 2);

  typedef struct {
    acc_t [DRAIN_PX-1:0][LANES-1:0] data;
    logic [12:0] x;
    logic [10:0] y;
    logic quad;
    logic first;
    logic last;
    job_t job;
  } beat_t;

  typedef struct {
    step_t  step;
    psums_t data;
  } step_entry_t;

  logic clk;
  logic rst_n;
  logic p_valid;
  step_t p_step;
  psums_t p_data;
  logic job_valid;
  job_t job;
  logic job_ready;
  logic drain_valid;
  drain_t drain;
  logic drain_ready;
  logic drained_valid;
  logic drained_buf;
  logic clear;
  logic idle;

  int errors = 0;
  longint cycle = 0;
  int stall_pct;
  int gap_pct;
  int accs;
  int clear_every;
  int beats_seen = 0;
  int beats_expected = 0;
  int drained_seen = 0;
  int resets_done = 0;
  longint job_start_cycle = 0;
  longint job_cycles = 0;
  bit traffic_on = 1'b0;
  bit present_next = 1'b0;
  step_t last_taken;
  bit have_taken = 1'b0;
  logic [1:0] buf_free;

  // Reference state
  longint model_acc[2][ACC_ROWS][GROUPS][LANES];
  logic [12:0] model_ox[2][ACC_ROWS];
  logic [10:0] model_oy[2][ACC_ROWS];
  beat_t expect_q[$];
  step_entry_t step_q[$];
  longint steps_queued = 0;
  longint last_touch[2][ACC_ROWS];
  job_t job_q[$];
  logic expect_drained_q[$];

  pnp_acc u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_p_valid(p_valid),
      .i_p_step(p_step),
      .i_p_data(p_data),
      .i_job_valid(job_valid),
      .i_job(job),
      .o_job_ready(job_ready),
      .o_drain_valid(drain_valid),
      .o_drain(drain),
      .i_drain_ready(drain_ready),
      .o_drained_valid(drained_valid),
      .o_drained_buf(drained_buf),
      .i_clear(clear),
      .o_idle(idle)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Count cycles and stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display(
          "TEST FAILED: watchdog after %0d cycles (%0d beats checked, %0d expected beats left)",
          WATCHDOG_CYCLES, beats_seen, expect_q.size());
      $finish;
    end
  end

  function automatic longint wrap(longint value, longint modulus);
    longint r;
    r = value & (modulus - 1);
    if (r >= modulus / 2) r -= modulus;
    return r;
  endfunction

  // Random field values for the parts of a job that the accumulator only echoes
  function automatic job_t random_job(logic buffer, mode_e mode, int tiles);
    job_t j;
    logic [$bits(job_t)-1:0] raw;
    for (int i = 0; i < $bits(job_t); i += 32) begin
      raw[i+:32] = $urandom;
    end
    j = job_t'(raw);
    j.buffer = buffer;
    j.mode = mode;
    j.fp16 = 1'b0;
    j.tiles = 7'(tiles);
    return j;
  endfunction

  // Random step fields of an INT8 layer
  function automatic step_t random_step();
    logic [$bits(step_t)-1:0] raw;
    step_t s;
    for (int i = 0; i < $bits(step_t); i += 32) begin
      raw[i+:32] = $urandom;
    end
    s = step_t'(raw);
    s.fp16 = 1'b0;
    return s;
  endfunction

  // Output transform of the reference: Y = A^T M A, wrapped to 38 bits, divided by 4
  function automatic void push_expected(logic b, job_t j);
    int at[2][4] = '{'{1, 1, 1, 0}, '{0, 1, -1, -1}};
    beat_t beat;
    longint m[4][4];
    longint y;
    for (int row = 0; row < j.tiles; row++) begin
      if (j.mode == MODE_WINO2) begin
        beat.quad = 1'b1;
        beat.x = model_ox[b][row];
        beat.y = model_oy[b][row];
        beat.first = row == 0;
        beat.last = row == j.tiles - 1;
        beat.job = j;
        for (int l = 0; l < LANES; l++) begin
          for (int i = 0; i < 4; i++) begin
            for (int c = 0; c < 4; c++) begin
              m[i][c] = model_acc[b][row][4*i+c][l];
            end
          end
          for (int r = 0; r < 2; r++) begin
            for (int s = 0; s < 2; s++) begin
              y = 0;
              for (int i = 0; i < 4; i++) begin
                for (int c = 0; c < 4; c++) begin
                  y += at[r][i] * m[i][c] * at[s][c];
                end
              end
              y = wrap(y, XF_MOD) >>> 2;
              beat.data[2*r+s][l] = ACC_W'(y);
            end
          end
        end
        expect_q.push_back(beat);
      end else begin
        for (int k = 0; k < 4; k++) begin
          beat.quad = 1'b0;
          beat.x = model_ox[b][row] + 13'(4 * k);
          beat.y = model_oy[b][row];
          beat.first = row == 0 && k == 0;
          beat.last = row == j.tiles - 1 && k == 3;
          beat.job = j;
          for (int p = 0; p < DRAIN_PX; p++) begin
            for (int l = 0; l < LANES; l++) begin
              beat.data[p][l] = ACC_W'(model_acc[b][row][4*k+p][l]);
            end
          end
          expect_q.push_back(beat);
        end
      end
    end
  endfunction

  // Queue one step for the driver
  function automatic void send_step(step_t s, psums_t d);
    step_q.push_back('{s, d});
    steps_queued++;
  endfunction

  // Pad with idle steps so that a row is touched again only ACC_RMW_LAT steps later
  function automatic void space_row(logic b, int r);
    step_t s;
    while (steps_queued - last_touch[b][r] < ACC_RMW_LAT) begin
      s = random_step();
      s.idle = 1'b1;
      s.acc_last = 1'b0;
      send_step(s, psums_t'(0));
    end
    last_touch[b][r] = steps_queued;
  endfunction

  // One accumulation: passes over a batch of rows, write then add
  task automatic run_accumulation(int n);
    logic b;
    mode_e mode;
    int tiles;
    int passes;
    int order[$];
    logic last_on_pad;
    logic partial;
    logic reached[ACC_ROWS];
    job_t j;
    step_t s;
    psums_t d;
    b = 1'(n % 2);
    case ($urandom_range(
        5
    ))
      0: mode = MODE_DIRECT;
      1: mode = MODE_DW;
      2: mode = MODE_CONV1;
      3: mode = MODE_MATMUL;
      default: mode = MODE_WINO2;
    endcase
    case ($urandom_range(
        3
    ))
      0: tiles = $urandom_range(1, 4);
      1: tiles = ACC_ROWS;
      default: tiles = $urandom_range(1, ACC_ROWS);
    endcase
    passes = $urandom_range(1, 6);
    last_on_pad = $urandom_range(1) == 1;
    for (int r = 0; r < tiles; r++) order.push_back(r);
    order.shuffle();

    // Wait for the buffer's previous drain
    while (!buf_free[b]) @(posedge clk);
    buf_free[b] = 1'b0;
    j = random_job(b, mode, tiles);
    job_q.push_back(j);
    for (int r = 0; r < tiles; r++) begin
      model_ox[b][r] = 13'($urandom);
      model_oy[b][r] = 11'($urandom);
    end

    // Some accumulations reach rows in several passes, as position rounds do:
    // the first pass that reaches a row writes it, later ones add.
    partial = $urandom_range(2) == 0;
    for (int r = 0; r < tiles; r++) reached[r] = 1'b0;
    for (int p = 0; p < passes; p++) begin
      int rows[$];
      rows = {};
      foreach (order[i]) begin
        if (!partial || p == passes - 1 && !reached[order[i]] || $urandom_range(1) == 1) begin
          rows.push_back(order[i]);
        end
      end
      if (p == passes - 1 && rows.size() == 0) last_on_pad = 1'b1;
      foreach (rows[i]) begin
        int r;
        r = rows[i];
        s = random_step();
        s.idle = 1'b0;
        s.row = 6'(r);
        s.buffer = b;
        s.add = reached[r];
        s.ox = model_ox[b][r];
        s.oy = model_oy[b][r];
        s.acc_last = p == passes - 1 && i == rows.size() - 1 && !last_on_pad;
        for (int g = 0; g < GROUPS; g++) begin
          for (int l = 0; l < LANES; l++) begin
            d[g][l] = psum_t'($urandom);
            if ($urandom_range(7) == 0) d[g][l] = $urandom_range(1) ? 32'h7fff_ffff : 32'h8000_0000;
            if (!reached[r]) model_acc[b][r][g][l] = longint'(d[g][l]);
            else model_acc[b][r][g][l] = wrap(model_acc[b][r][g][l] + longint'(d[g][l]), ACC_MOD);
          end
        end
        reached[r] = 1'b1;
        space_row(b, r);
        send_step(s, d);
      end
    end
    if (last_on_pad) begin
      s = random_step();
      s.idle = 1'b1;
      s.buffer = b;
      s.acc_last = 1'b1;
      send_step(s, psums_t'(0));
    end
    push_expected(b, j);
    expect_drained_q.push_back(b);
  endtask

  // Present steps in order with random gaps
  initial begin
    p_valid = 1'b0;
    p_step  = '0;
    p_data  = '0;
    forever begin
      @(posedge clk);
      if (traffic_on && step_q.size() > 0 && (present_next || $urandom_range(99) >= gap_pct)) begin
        p_valid <= 1'b1;
        p_step  <= step_q[0].step;
        p_data  <= step_q[0].data;
        present_next = 1'b0;
        void'(step_q.pop_front());
      end else begin
        p_valid <= 1'b0;
        p_step  <= random_step();
      end
    end
  end

  // Note the last step taken outside reset, which the update pipeline still holds after one
  always @(posedge clk) begin
    if (rst_n === 1'b1 && p_valid) begin
      last_taken = p_step;
      have_taken = 1'b1;
    end
  end

  // Present jobs in order with random delays
  initial begin
    job_valid = 1'b0;
    job = '0;
    forever begin
      @(posedge clk);
      if (!traffic_on) begin
        job_valid <= 1'b0;
      end else if (job_valid && job_ready) begin
        job_valid <= 1'b0;
        void'(job_q.pop_front());
      end else if (!job_valid && job_q.size() > 0 && $urandom_range(3) == 0) begin
        job_valid <= 1'b1;
        job <= job_q[0];
      end
    end
  end

  // Check drain beats against the reference
  always @(posedge clk) begin
    if (rst_n) begin
      drain_ready <= $urandom_range(99) >= stall_pct;
      if (drain_valid && drain_ready) begin
        beat_t e;
        beats_seen++;
        if (drain.first) job_start_cycle = cycle;
        if (drain.last) job_cycles += cycle - job_start_cycle + 1;
        if (expect_q.size() == 0) begin
          $display("TEST FAILED: unexpected beat at cycle %0d", cycle);
          errors++;
        end else begin
          e = expect_q.pop_front();
          if (drain.data !== e.data || drain.x !== e.x || drain.y !== e.y || drain.quad !== e.quad ||
              drain.first !== e.first || drain.last !== e.last || drain.job !== e.job) begin
            errors++;
            if (errors < 10) begin
              $display(
                  "mismatch at cycle %0d beat %0d: x %0d/%0d y %0d/%0d quad %0b/%0b first %0b/%0b last %0b/%0b job %0b",
                  cycle, beats_seen, drain.x, e.x, drain.y, e.y, drain.quad, e.quad, drain.first,
                  e.first, drain.last, e.last, drain.job === e.job);
              for (int p = 0; p < DRAIN_PX; p++) begin
                $display("  pixel %0d lane 0: got %0d expected %0d", p, drain.data[p][0],
                         e.data[p][0]);
              end
            end
          end
        end
      end
      if (drained_valid) begin
        drained_seen++;
        if (expect_drained_q.size() == 0 || expect_drained_q[0] !== drained_buf) begin
          $display("TEST FAILED: unexpected drained pulse for buffer %0d", drained_buf);
          errors++;
        end else begin
          void'(expect_drained_q.pop_front());
        end
        buf_free[drained_buf] = 1'b1;
      end
    end else begin
      drain_ready <= 1'b0;
    end
  end

  // Reset in mid-traffic: drop everything in flight and carry on
  initial begin
    int reset_at;
    if ($value$plusargs("reset_at=%d", reset_at)) begin
      while (cycle < reset_at) @(posedge clk);
      $display("reset at cycle %0d with %0d beats and %0d steps pending", cycle, expect_q.size(),
               step_q.size());
      rst_n <= 1'b0;
      traffic_on = 1'b0;
      repeat (3) @(posedge clk);
      step_q = {};
      job_q = {};
      expect_q = {};
      expect_drained_q = {};
      buf_free = 2'b11;

      // Aim the first step after the reset at the row of the last step taken before it.
      // It writes a row that no accumulation drains before writing it again.
      if ($test$plusargs("reset_hit")) begin
        step_t  s;
        psums_t d;
        if (!have_taken) begin
          $display("TEST FAILED: no step was taken before the reset");
          errors++;
        end
        s = random_step();
        s.idle = 1'b0;
        s.buffer = last_taken.buffer;
        s.row = last_taken.row;
        s.add = 1'b0;
        s.acc_last = 1'b0;
        for (int g = 0; g < GROUPS; g++) begin
          for (int l = 0; l < LANES; l++) d[g][l] = psum_t'($urandom);
        end
        send_step(s, d);
        last_touch[s.buffer][s.row] = steps_queued;
        present_next = 1'b1;
        $display("first step after the reset writes buffer %0d row %0d", s.buffer, s.row);
      end

      // Offer a step in the first cycle after the reset ends
      traffic_on = 1'b1;
      @(posedge clk);
      rst_n <= 1'b1;
      resets_done++;
    end
  end

  // Reset, then accumulations with clears between phases
  initial begin
    if (!$value$plusargs("accs=%d", accs)) accs = 40;
    if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 30;
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 10;
    if (!$value$plusargs("clear_every=%d", clear_every)) clear_every = 0;
    $display("accumulator test: %0d accumulations, stall %0d%%, gaps %0d%%, clear every %0d", accs,
             stall_pct, gap_pct, clear_every);
    rst_n = 1'b0;
    clear = 1'b0;
    buf_free = 2'b11;
    repeat (4) @(posedge clk);
    traffic_on = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int n = 0, k = 0; n < accs; n++, k++) begin
      if (clear_every > 0 && k == clear_every) begin
        // Let the unit finish, then return it to its reset state
        while (expect_q.size() > 0 || job_q.size() > 0 || job_valid || step_q.size() > 0)
        @(posedge clk);
        repeat (3) @(posedge clk);
        while (!idle) @(posedge clk);
        clear <= 1'b1;
        @(posedge clk);
        clear <= 1'b0;
        buf_free = 2'b11;
        k = 0;
        $display("cleared after accumulation %0d", n);
      end
      run_accumulation(k);
      if (n % 10 == 9) $display("sent %0d accumulations, %0d beats checked", n + 1, beats_seen);
    end

    // Wait for the last drain
    while (expect_q.size() > 0 || expect_drained_q.size() > 0) @(posedge clk);
    repeat (10) @(posedge clk);
    if (!idle) begin
      $display("TEST FAILED: not idle at the end");
      errors++;
    end
    $display("%0d beats checked, %0d drains, %0d errors", beats_seen, drained_seen, errors);
    $display("drain beats took %0d cycles from first to last beat of each job", job_cycles);
    if ($test$plusargs("reset_at") && resets_done == 0) begin
      $display("TEST FAILED: the run ended before its reset");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
