// Accumulator testbench

module tb_pnp_acc;
  import pnp_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam longint ACC_MOD = 64'sd1 <<< ACC_W;
  localparam longint XF_MOD = 64'sd1 <<< (ACC_W + 2);
  localparam longint ACC_MAX = (64'sd1 <<< (ACC_W - 1)) - 1;
  localparam longint ACC_MIN = -(64'sd1 <<< (ACC_W - 1));

  // Sparse stimulus sizes
  localparam int SPARSE_PAIRS = 4096;
  localparam int STEP_PAIRS = 2047;
  localparam longint WIDE_OUTPUT = 64'sd1 <<< 32;

  typedef struct {
    acc_t [DRAIN_PX-1:0][LANES-1:0] data;
    logic [12:0] x;
    logic [10:0] y;
    logic quad;
    logic first;
    logic last;
    job_t job;
    int wide;
    longint peak;
  } beat_t;

  int accs;
  int clear_every;
  int s2_pct;
  int sparse_pct;
  int sparse_jobs = 0;
  int wide_outputs = 0;
  longint peak_output = 0;
  longint job_start_cycle = 0;
  longint job_cycles = 0;
  bit present_next = 1'b0;
  step_t last_taken;
  bit have_taken = 1'b0;

  // Reference state
  longint model_acc[2][ACC_ROWS][GROUPS][LANES];
  logic [12:0] model_ox[2][ACC_ROWS];
  logic [10:0] model_oy[2][ACC_ROWS];
  beat_t expect_q[$];
  longint steps_queued = 0;
  longint last_touch[2][ACC_ROWS];

  `include "acc_bench.svh"

  function automatic longint wrap(longint value, longint modulus);
    longint r;
    r = value & (modulus - 1);
    if (r >= modulus / 2) r -= modulus;
    return r;
  endfunction

  // Random step fields of an INT8 layer
  function automatic step_t random_step();
    step_t s;
    s = step_t'(random_step_bits());
    s.fp16 = 1'b0;
    return s;
  endfunction

  function automatic longint magnitude(longint value);
    return value < 0 ? -value : value;
  endfunction

  // Output transform of the reference: Y = A^T M A, wrapped to 38 bits, divided by 4.
  // A sparse job keeps the factor of four, and its Y must lie in the signed 36-bit range.
  function automatic void push_expected(logic b, job_t j);
    int at[2][4] = '{'{1, 1, 1, 0}, '{0, 1, -1, -1}};
    int at_s2[3][4] = '{'{1, 1, 1, 0}, '{0, 1, -1, 0}, '{0, 1, 1, 1}};
    beat_t beat;
    longint m[4][4];
    longint y;
    for (int row = 0; row < j.tiles; row++) begin
      if (j.mode == MODE_WINO2 && j.stride2) begin
        // Stride 2: three row beats of three pixels, pixel 3 zero
        for (int r = 0; r < 3; r++) begin
          beat.quad = 1'b0;
          beat.wide = 0;
          beat.peak = 0;
          beat.x = model_ox[b][row];
          beat.y = model_oy[b][row] + 11'(r);
          beat.first = row == 0 && r == 0;
          beat.last = row == j.tiles - 1 && r == 2;
          beat.job = j;
          for (int l = 0; l < LANES; l++) begin
            for (int i = 0; i < 4; i++) begin
              for (int c = 0; c < 4; c++) begin
                m[i][c] = model_acc[b][row][4*i+c][l];
              end
            end
            for (int s = 0; s < 3; s++) begin
              y = 0;
              for (int i = 0; i < 4; i++) begin
                for (int c = 0; c < 4; c++) begin
                  y += at_s2[r][i] * m[i][c] * at_s2[s][c];
                end
              end
              y = wrap(y, XF_MOD) >>> 2;
              beat.data[s][l] = ACC_W'(y);
            end
            beat.data[3][l] = '0;
          end
          expect_q.push_back(beat);
        end
      end else if (j.mode == MODE_WINO2) begin
        beat.quad = 1'b1;
        beat.x = model_ox[b][row];
        beat.y = model_oy[b][row];
        beat.first = row == 0;
        beat.last = row == j.tiles - 1;
        beat.job = j;
        beat.wide = 0;
        beat.peak = 0;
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
              if (j.sparse) begin
                if (y < ACC_MIN || y > ACC_MAX) begin
                  $display("TEST FAILED: sparse reference output %0d is outside the 36-bit range",
                           y);
                  errors++;
                end
                if (magnitude(y) > WIDE_OUTPUT) beat.wide++;
                if (magnitude(y) > beat.peak) beat.peak = magnitude(y);
              end else begin
                y = wrap(y, XF_MOD) >>> 2;
              end
              beat.data[2*r+s][l] = ACC_W'(y);
            end
          end
        end
        expect_q.push_back(beat);
      end else begin
        for (int k = 0; k < 4; k++) begin
          beat.quad = 1'b0;
          beat.wide = 0;
          beat.peak = 0;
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

  // Transform an input tile, V = B^T d B
  function automatic void input_transform(input int tile[4][4], output longint v[4][4]);
    int bt[4][4] = '{'{1, 0, -1, 0}, '{0, 1, 1, 0}, '{0, -1, 1, 0}, '{0, 1, 0, -1}};
    for (int i = 0; i < 4; i++) begin
      for (int c = 0; c < 4; c++) begin
        v[i][c] = 0;
        for (int a = 0; a < 4; a++) begin
          for (int k = 0; k < 4; k++) v[i][c] += bt[i][a] * tile[a][k] * bt[c][k];
        end
      end
    end
  endfunction

  // Draw the position terms u * V of one input lane pair of a sparse set
  // A pushed pair takes two tiles at the INT8 extremes. Each position then picks the tile and
  // the weight that move the chosen pixel outwards, as the specification's worst case does.
  function automatic void sparse_pair(int pixel, int sign, output longint term[GROUPS]);
    int at[2][4] = '{'{1, 1, 1, 0}, '{0, 1, -1, -1}};
    int first_tile[4][4];
    int second_tile[4][4];
    longint first_v[4][4];
    longint second_v[4][4];
    for (int a = 0; a < 4; a++) begin
      for (int k = 0; k < 4; k++) begin
        if (sign != 0) begin
          first_tile[a][k]  = $urandom_range(1) ? 127 : -128;
          second_tile[a][k] = $urandom_range(1) ? 127 : -128;
        end else begin
          first_tile[a][k]  = int'($urandom_range(255)) - 128;
          second_tile[a][k] = int'($urandom_range(255)) - 128;
        end
      end
    end
    input_transform(first_tile, first_v);
    input_transform(second_tile, second_v);

    for (int g = 0; g < GROUPS; g++) begin
      int coef;
      int u;
      longint v;
      coef = at[pixel/2][g/4] * at[pixel%2][g%4];
      if (sign != 0 && coef != 0) begin
        v = magnitude(second_v[g/4][g%4]) > magnitude(first_v[g/4][g%4]) ? second_v[g/4][g%4] :
            first_v[g/4][g%4];
        u = (longint'(sign * coef) * v > 0) ? 2047 : -2048;
      end else begin
        v = $urandom_range(1) ? second_v[g/4][g%4] : first_v[g/4][g%4];
        u = ($urandom_range(3) == 0) ? 0 : int'($urandom_range(4095)) - 2048;
      end
      term[g] = longint'(u) * v;
    end
  endfunction

  // One accumulation: passes over a batch of rows, write then add
  task automatic run_accumulation(int n);
    logic b;
    mode_e mode;
    logic stride2;
    logic sparse;
    int push_pixel[ACC_ROWS][LANES];
    int push_sign[ACC_ROWS][LANES];
    int pairs_left[ACC_ROWS][LANES];
    longint sparse_d[GROUPS][LANES];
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

    // Stride-2 jobs only where asked, so other runs keep their stimulus
    stride2 = 1'b0;
    if (s2_pct > 0) begin
      if ($urandom_range(99) < s2_pct) mode = MODE_WINO2;
      stride2 = $urandom_range(1) == 1 || mode == MODE_WINO2;
      if (mode == MODE_WINO2 && $urandom_range(3) == 0) stride2 = 1'b0;
    end

    // Sparse jobs only where asked, as INT8 F(2x2) stride 1
    sparse = 1'b0;
    if (sparse_pct > 0 && $urandom_range(99) < sparse_pct) begin
      mode = MODE_WINO2;
      stride2 = 1'b0;
      sparse = 1'b1;
    end
    case ($urandom_range(
        3
    ))
      0: tiles = $urandom_range(1, 4);
      1: tiles = ACC_ROWS;
      default: tiles = $urandom_range(1, ACC_ROWS);
    endcase
    passes = $urandom_range(1, 6);
    if (sparse) passes = $urandom_range(2, 6);
    last_on_pad = $urandom_range(1) == 1;
    for (int r = 0; r < tiles; r++) order.push_back(r);
    order.shuffle();

    // Wait for the buffer's previous drain
    while (!buf_free[b]) @(posedge clk);
    buf_free[b] = 1'b0;
    j = random_job(b, mode, 1'b0, stride2, tiles);
    j.sparse = sparse;
    sparse_jobs += sparse;
    job_q.push_back(j);

    // Push a quarter of the sparse rows and lanes towards the bound at one pixel
    if (sparse) begin
      for (int r = 0; r < tiles; r++) begin
        for (int l = 0; l < LANES; l++) begin
          push_pixel[r][l] = $urandom_range(3);
          push_sign[r][l]  = ($urandom_range(3) != 0) ? 0 : ($urandom_range(1) ? 1 : -1);
          pairs_left[r][l] = SPARSE_PAIRS;
        end
      end
    end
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

        // Draw each lane's sparse step as the sum of up to 2,047 lane pairs with the same
        // tiles and weights. A few passes then reach the 4,096 pairs of 8,192 input channels
        // without any step leaving 32 bits.
        if (sparse) begin
          for (int l = 0; l < LANES; l++) begin
            longint term[GROUPS];
            int pairs;
            pairs = pairs_left[r][l] < STEP_PAIRS ? pairs_left[r][l] : STEP_PAIRS;
            if (push_sign[r][l] == 0) pairs = $urandom_range(pairs);
            pairs_left[r][l] -= pairs;
            sparse_pair(push_pixel[r][l], push_sign[r][l], term);
            for (int g = 0; g < GROUPS; g++) sparse_d[g][l] = longint'(pairs) * term[g];
          end
        end
        for (int g = 0; g < GROUPS; g++) begin
          for (int l = 0; l < LANES; l++) begin
            if (sparse) begin
              d[g][l] = psum_t'(sparse_d[g][l]);
            end else begin
              d[g][l] = psum_t'($urandom);
              if ($urandom_range(7) == 0)
                d[g][l] = $urandom_range(1) ? 32'h7fff_ffff : 32'h8000_0000;
            end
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

  // Present steps with random gaps, or at once after a reset that aims at a row
  function automatic bit step_may_enter(step_t s);
    return present_next || $urandom_range(99) >= gap_pct;
  endfunction

  function automatic void step_entered(step_t s);
    present_next = 1'b0;
  endfunction

  function automatic step_t idle_step();
    return random_step();
  endfunction

  // Note the last step taken outside reset, which the update pipeline still holds after one
  always @(posedge clk) begin
    if (rst_n === 1'b1 && p_valid) begin
      last_taken = p_step;
      have_taken = 1'b1;
    end
  end

  // Check a drain beat against the reference
  task automatic check_beat();
    beat_t e;
    if (drain.first) job_start_cycle = cycle;
    if (drain.last) job_cycles += cycle - job_start_cycle + 1;
    if (expect_q.size() == 0) begin
      $display("TEST FAILED: unexpected beat at cycle %0d", cycle);
      errors++;
    end else begin
      e = expect_q.pop_front();
      wide_outputs += e.wide;
      if (e.peak > peak_output) peak_output = e.peak;
      if (drain.data !== e.data || drain.x !== e.x || drain.y !== e.y || drain.quad !== e.quad ||
          drain.first !== e.first || drain.last !== e.last || drain.job !== e.job) begin
        errors++;
        if (errors < 10) begin
          $display(
              "mismatch at cycle %0d beat %0d: x %0d/%0d y %0d/%0d quad %0b/%0b first %0b/%0b last %0b/%0b job %0b",
              cycle, beats_seen, drain.x, e.x, drain.y, e.y, drain.quad, e.quad, drain.first,
              e.first, drain.last, e.last, drain.job === e.job);
          for (int p = 0; p < DRAIN_PX; p++) begin
            $display("  pixel %0d lane 0: got %0d expected %0d", p, drain.data[p][0], e.data[p][0]);
          end
        end
      end
    end
  endtask

  // Reset in mid-traffic: drop everything in flight and carry on
  initial begin
    int reset_at;
    if ($value$plusargs("reset_at=%d", reset_at)) begin
      while (cycle < reset_at) @(posedge clk);
      $display("reset at cycle %0d with %0d beats and %0d steps pending", cycle, expect_q.size(),
               step_q.size());
      reset_begin();
      expect_q = {};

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

      reset_end();
    end
  end

  // Reset, then accumulations with clears between phases
  initial begin
    if (!$value$plusargs("accs=%d", accs)) accs = 40;
    if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 30;
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 10;
    if (!$value$plusargs("clear_every=%d", clear_every)) clear_every = 0;
    if (!$value$plusargs("s2_pct=%d", s2_pct)) s2_pct = 0;
    if (!$value$plusargs("sparse_pct=%d", sparse_pct)) sparse_pct = 0;
    $display(
        "accumulator test: %0d accumulations, stall %0d%%, gaps %0d%%, clear every %0d, stride-2 F(2x2) %0d%%, sparse %0d%%",
        accs, stall_pct, gap_pct, clear_every, s2_pct, sparse_pct);
    start_traffic();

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
    check_end();
    if (sparse_pct > 0) begin
      $display(
          "%0d sparse jobs, %0d checked outputs above 2^32 in magnitude, largest %0d (2^%0.2f)",
          sparse_jobs, wide_outputs, peak_output, peak_output > 0 ? $ln(real'(peak_output)) / $ln
          (2.0) : 0.0);
      if (sparse_jobs == 0 || wide_outputs == 0) begin
        $display("TEST FAILED: no checked sparse output exceeded 2^32 in magnitude");
        errors++;
      end
    end
    $display("%0d beats checked, %0d drains, %0d errors", beats_seen, drained_seen, errors);
    $display("drain beats took %0d cycles from first to last beat of each job", job_cycles);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
