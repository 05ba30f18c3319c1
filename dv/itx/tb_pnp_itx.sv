// Input transform testbench

module tb_pnp_itx;
  import pnp_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned MEM_WORDS = 1 << SPAD_AW;
  localparam int unsigned PIXEL_W = 8;

  // Odd last pairs place their second plane here, above every plane the bench reads
  localparam int unsigned OUTSIDE_BASE = 16'hC000;
  localparam int unsigned OUTSIDE_SPAN = 16'h2000;

  typedef struct {
    step_t  step;
    vin_t   data;
    vpair_t pair;
  } expect_t;

  logic clk;
  logic rst_n;
  logic step_valid;
  step_t step;
  logic step_ready;
  logic [ITX_PORTS-1:0] sp_valid;
  spad_addr_t [ITX_PORTS-1:0] sp_addr;
  logic [ITX_PORTS-1:0] sp_gnt;
  spad_word_t [ITX_PORTS-1:0] sp_rdata;
  logic [ITX_PORTS-1:0] sp_rvalid;
  logic v_valid;
  step_t v_step;
  vin_t v_data;
  vpair_t v_pair;
  logic retire_valid;
  logic retire_task_last;
  logic clear;
  logic idle;

  // Scratchpad model
  spad_word_t mem[MEM_WORDS];
  logic [SPAD_BANKS-1:0] bank_busy_r;
  int grant_pct;
  int start_lane_r;
  logic [ITX_PORTS-1:0] pipe_valid_r[SPAD_RD_LAT];
  spad_word_t [ITX_PORTS-1:0] pipe_data_r[SPAD_RD_LAT];

  // Checking state
  // Loop bounds held in variables so that the simulator compiles loops instead of unrolling them
  int lanes_n;
  int groups_n;
  int wino_n;

  int cycle;
  int errors;
  int checked;
  int steps_accepted;
  int steps_out;
  int retired;
  longint reads_granted;
  longint reads_expected;
  longint reads_least;
  bit reads_exact;
  expect_t expected[$];
  logic retire_expected[$];
  step_t pending[$];
  int valid_pct;
  bit four_state;
  bit have_previous;
  step_t previous;

  // FP16 case from the Python generator: steps and their expected V
  step_t case_steps[$];
  vin_t case_data[$];
  bit mix;
  bit reset_mid;
  bit rate_check;
  int rate_slack;
  int s2_pct;
  int sp_pct;
  int outside_reads;
  int sparse_checked;
  int single_checked;

  pnp_itx dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_step_valid(step_valid),
      .i_step(step),
      .o_step_ready(step_ready),
      .o_sp_valid(sp_valid),
      .o_sp_addr(sp_addr),
      .i_sp_gnt(sp_gnt),
      .i_sp_rdata(sp_rdata),
      .i_sp_rvalid(sp_rvalid),
      .o_v_valid(v_valid),
      .o_v_step(v_step),
      .o_v_data(v_data),
      .o_v_pair(v_pair),
      .o_retire_valid(retire_valid),
      .o_retire_task_last(retire_task_last),
      .i_clear(clear),
      .o_idle(idle)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Stop a hung run
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

  // Grant one lane per bank, after other requesters took some banks
  always_comb begin
    logic [SPAD_BANKS-1:0] taken;
    taken  = bank_busy_r;
    sp_gnt = '0;
    for (int n = 0; n < ITX_PORTS; n++) begin
      int lane;
      int bank;
      lane = (start_lane_r + n) % ITX_PORTS;
      bank = int'(sp_addr[lane]) % SPAD_BANKS;
      if (sp_valid[lane] && !taken[bank]) begin
        sp_gnt[lane] = 1'b1;
        taken[bank]  = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < SPAD_BANKS; b++) begin
      bank_busy_r[b] <= ($urandom_range(99, 0) >= grant_pct);
    end
    start_lane_r <= $urandom_range(ITX_PORTS - 1, 0);
    if (!rst_n) begin
      for (int s = 0; s < SPAD_RD_LAT; s++) pipe_valid_r[s] <= '0;
    end else begin
      for (int j = 0; j < ITX_PORTS; j++) begin
        pipe_valid_r[0][j] <= sp_valid[j] && sp_gnt[j];
        pipe_data_r[0][j] <= (sp_valid[j] && sp_gnt[j]) ? mem[sp_addr[j]] : spad_word_t'({4{$urandom}});
      end
      for (int s = 1; s < SPAD_RD_LAT; s++) begin
        pipe_valid_r[s] <= pipe_valid_r[s-1];
        pipe_data_r[s]  <= pipe_data_r[s-1];
      end
    end
  end

  assign sp_rvalid = pipe_valid_r[SPAD_RD_LAT-1];
  assign sp_rdata  = pipe_data_r[SPAD_RD_LAT-1];

  // Pixel (x, y) lane i of a plane, as the window definition reads it
  function automatic logic signed [PIXEL_W-1:0] plane_pixel(
      spad_addr_t base, logic [15:0] pitch, logic [LANES-1:0] mask, int x, int y, int i);
    spad_addr_t word;
    word = base + spad_addr_t'(y * int'(pitch) + (x >> 1));
    if (!mask[i]) return '0;
    return mem[word][(x%2)*64+i*PIXEL_W+:PIXEL_W];
  endfunction

  function automatic logic signed [PIXEL_W-1:0] pixel(step_t s, int x, int y, int i);
    return plane_pixel(s.plane_base, s.row_pitch, s.lane_mask, x, y, i);
  endfunction

  // V of the second block of a sparse step, zero for every other step
  function automatic vpair_t pair_of(step_t s);
    vpair_t v;
    int bt[4][4];
    bt = '{'{1, 0, -1, 0}, '{0, 1, 1, 0}, '{0, -1, 1, 0}, '{0, 1, 0, -1}};
    v  = '0;
    if (!s.sparse) return v;
    for (int g = 0; g < groups_n; g++) begin
      for (int i = 0; i < lanes_n; i++) begin
        int sum;
        sum = 0;
        for (int y = 0; y < wino_n; y++) begin
          for (int x = 0; x < wino_n; x++) begin
            sum += bt[g/4][y] * bt[g%4][x] * int'(plane_pixel(s.pair_base, s.row_pitch, s.pair_mask,
                                                              int'(s.ix) + x, int'(s.iy) + y, i));
          end
        end
        v[g][i] = elem_t'(sum);
      end
    end
    return v;
  endfunction

  // Stride-2 F(2x2) step: phase p = round[1], q = round[0]
  function automatic bit is_phase(step_t s);
    return s.mode == MODE_WINO2 && s.stride2;
  endfunction

  // Phase tile entry (a, b) that is not read and holds zero
  function automatic bit forced_zero(step_t s, int a, int b);
    return (s.round[1] && a == 3) || (s.round[0] && b == 3);
  endfunction

  // Independent window computation
  function automatic vin_t window_of(step_t s);
    vin_t v;
    int bt[4][4];
    int bt_phase[4][4];
    bt = '{'{1, 0, -1, 0}, '{0, 1, 1, 0}, '{0, -1, 1, 0}, '{0, 1, 0, -1}};
    bt_phase = '{'{1, 0, -1, 0}, '{0, 1, 1, 0}, '{0, -1, 1, 0}, '{0, -1, 0, 1}};
    for (int g = 0; g < groups_n; g++) begin
      for (int i = 0; i < lanes_n; i++) begin
        if (is_phase(s)) begin
          int r;
          int c;
          int sum;
          r   = g / 4;
          c   = g % 4;
          sum = 0;
          for (int a = 0; a < wino_n; a++) begin
            for (int b = 0; b < wino_n; b++) begin
              int d;
              d = forced_zero(s, a, b) ? 0 : int'(pixel(s, int'(s.ix) + int'(s.round[0]) + 2 * b,
                                                        int'(s.iy) + int'(s.round[1]) + 2 * a, i));
              sum += bt_phase[r][a] * d * bt_phase[c][b];
            end
          end
          v[g][i] = elem_t'(sum);
        end else if (s.mode == MODE_WINO2) begin
          int r;
          int c;
          int sum;
          r   = g / 4;
          c   = g % 4;
          sum = 0;
          for (int y = 0; y < wino_n; y++) begin
            for (int x = 0; x < wino_n; x++) begin
              sum += bt[r][y] * int'(pixel(s, int'(s.ix) + x, int'(s.iy) + y, i)) * bt[c][x];
            end
          end
          v[g][i] = elem_t'(sum);
        end else begin
          v[g][i] = elem_t'(pixel(s, int'(s.ix) + g * (s.stride2 ? 2 : 1), int'(s.iy), i));
        end
      end
    end
    return v;
  endfunction

  // Words of one window row, as word columns
  function automatic void row_columns(step_t s, output int first, output int last);
    int span;
    if (s.mode == MODE_WINO4) span = 6;
    else if (s.mode == MODE_WINO2) span = 4;
    else if (s.stride2) span = 31;
    else span = 16;
    first = s.fp16 ? int'(s.ix) : int'(s.ix) >> 1;
    last  = s.fp16 ? int'(s.ix) + span - 1 : (int'(s.ix) + span - 1) >> 1;
  endfunction

  function automatic int rows_of(step_t s);
    if (s.mode == MODE_WINO4) return 6;
    if (s.mode == MODE_WINO2) return 4;
    return 1;
  endfunction

  // Scratchpad words of a phase tile, as addresses, without its forced zeros
  function automatic void phase_words(step_t s, ref int words[$]);
    words.delete();
    for (int a = 0; a < 4; a++) begin
      for (int b = 0; b < 4; b++) begin
        int row;
        int column;
        if (forced_zero(s, a, b)) continue;
        row = int'(s.iy) + int'(s.round[1]) + 2 * a;
        column = s.fp16 ? int'(s.ix) + int'(s.round[0]) + 2 * b : (int'(s.ix) >> 1) + b;
        words.push_back(int'(s.plane_base) + row * int'(s.row_pitch) + column);
      end
    end
  endfunction

  // Reads of a phase tile after the words it shares with the previous step
  function automatic int new_phase_words(step_t s, bit same_pass_only);
    int words[$];
    int prev_words[$];
    int count;
    phase_words(s, words);
    count = words.size();
    if (same_pass_only && (s.swap || s.ix < previous.ix)) return count;
    if (have_previous && is_phase(
            previous
        ) && previous.plane_base == s.plane_base && previous.row_pitch == s.row_pitch &&
            previous.iy == s.iy && previous.fp16 == s.fp16) begin
      phase_words(previous, prev_words);
      foreach (words[n]) begin
        foreach (prev_words[m]) begin
          if (words[n] == prev_words[m]) begin
            count--;
            break;
          end
        end
      end
    end
    return count;
  endfunction

  // Reads of a sparse step: two words a row of each plane, the second plane only with
  // its lanes on, less the columns shared with the previous sparse step of the same pair
  function automatic int new_sparse_words(step_t s, bit same_pass_only);
    int first;
    int prev_first;
    int shared;
    int words;
    int pair_words;
    first = int'(s.ix) >> 1;
    words = 2 * 4;
    pair_words = (s.pair_mask != '0) ? 2 * 4 : 0;
    if (same_pass_only && (s.swap || s.ix < previous.ix)) return words + pair_words;
    if (have_previous && previous.sparse && previous.plane_base == s.plane_base &&
        previous.pair_base == s.pair_base && previous.row_pitch == s.row_pitch &&
        previous.iy == s.iy) begin
      prev_first = int'(previous.ix) >> 1;
      shared = 0;
      for (int c = first; c <= first + 1; c++) begin
        if (c >= prev_first && c <= prev_first + 1) shared++;
      end
      words -= shared * 4;
      if (previous.pair_mask != '0 && s.pair_mask != '0) pair_words -= shared * 4;
    end
    return words + pair_words;
  endfunction

  // Reads a step needs after the words it shares with an earlier step. The spec bound
  // counts only the previous step of the same pass with the window moved right; the
  // lower bound counts every word shared with the previous step of the task.
  function automatic int new_words(step_t s, bit same_pass_only);
    int first;
    int last;
    int prev_first;
    int prev_last;
    int rows;
    int words;
    int shared;
    if (is_phase(s)) return new_phase_words(s, same_pass_only);
    if (s.sparse) return new_sparse_words(s, same_pass_only);
    rows = rows_of(s);
    row_columns(s, first, last);
    words = (last - first + 1) * rows;
    // FP16 stride-2 windows read every other word, and their tiles never overlap
    if (s.fp16 && s.stride2) return 16;
    if (same_pass_only && (s.swap || s.ix < previous.ix)) return words;
    if (have_previous && !previous.sparse && previous.plane_base == s.plane_base &&
        previous.row_pitch == s.row_pitch && previous.iy == s.iy && previous.fp16 == s.fp16 &&
        rows_of(
            previous
        ) == rows && !(previous.fp16 && previous.stride2) && !is_phase(
            previous
        )) begin
      row_columns(previous, prev_first, prev_last);
      shared = 0;
      for (int c = first; c <= last; c++) begin
        if (c >= prev_first && c <= prev_last) shared++;
      end
      words -= shared * rows;
    end
    return words;
  endfunction

  task automatic note_accepted(step_t s, bit given, vin_t data);
    expect_t entry;
    entry.step = s;
    entry.data = given ? data : window_of(s);
    entry.pair = pair_of(s);
    expected.push_back(entry);
    retire_expected.push_back(s.task_last);
    steps_accepted++;
    if (!s.idle) begin
      reads_expected += longint'(new_words(s, 1'b1));
      reads_least += longint'(new_words(s, 1'b0));
      previous = s;
      have_previous = 1'b1;
    end
    if (s.task_last) have_previous = 1'b0;
  endtask

  // Advance one cycle: check outputs and drive the next step
  task automatic next_cycle();
    @(posedge clk);
    #1;
    cycle++;
    check_outputs();
  endtask

  task automatic check_outputs();
    if (rst_n === 1'b1) check_known();
    reads_granted += $countones(sp_valid & sp_gnt);
    for (int j = 0; j < ITX_PORTS; j++) begin
      if (sp_valid[j] === 1'b1 && int'(sp_addr[j]) >= OUTSIDE_BASE) begin
        outside_reads++;
        errors++;
        if (errors < 20) begin
          $display("cycle %0d: port %0d reads word %0d of a plane that no step may read", cycle, j,
                   sp_addr[j]);
        end
      end
    end
    if (retire_valid) begin
      retired++;
      if (retire_expected.size() == 0) begin
        errors++;
        $display("cycle %0d: retire without a step", cycle);
      end else if (retire_expected.pop_front() !== retire_task_last) begin
        errors++;
        $display("cycle %0d: retire task_last mismatch", cycle);
      end
    end
    if (!v_valid) return;
    steps_out++;
    if (expected.size() == 0) begin
      errors++;
      $display("cycle %0d: output without a step", cycle);
      return;
    end
    begin
      expect_t head;
      head = expected.pop_front();
      if (v_step !== head.step) begin
        errors++;
        $display("cycle %0d: step out of order", cycle);
      end else if (!head.step.idle) begin
        for (int g = 0; g < groups_n; g++) begin
          for (int i = 0; i < lanes_n; i++) begin
            if (v_data[g][i] !== head.data[g][i]) begin
              errors++;
              if (errors < 20) begin
                $display(
                    "cycle %0d: mode %0d ix %0d iy %0d group %0d lane %0d got %0d expected %0d",
                    cycle, head.step.mode, head.step.ix, head.step.iy, g, i, v_data[g][i],
                    head.data[g][i]);
              end
            end
          end
        end
        for (int g = 0; g < groups_n; g++) begin
          for (int i = 0; i < lanes_n; i++) begin
            if (v_pair[g][i] !== head.pair[g][i]) begin
              errors++;
              if (errors < 20) begin
                $display(
                    "cycle %0d: sparse %0d ix %0d iy %0d group %0d lane %0d pair got %0d expected %0d",
                    cycle, head.step.sparse, head.step.ix, head.step.iy, g, i, v_pair[g][i],
                    head.pair[g][i]);
              end
            end
          end
        end
        checked++;
        if (head.step.sparse) sparse_checked++;
        if (head.step.sparse && head.step.pair_mask == '0) single_checked++;
      end
    end
  endtask

  // Flag an unknown output outside reset. A four-state run reaches this with every
  // register that reset leaves alone starting at X.
  task automatic check_known();
    bit known;
    known = !$isunknown({step_ready, sp_valid, v_valid, retire_valid, idle});
    for (int j = 0; j < ITX_PORTS; j++) begin
      if (sp_valid[j] === 1'b1 && $isunknown(sp_addr[j])) known = 1'b0;
    end
    if (v_valid === 1'b1 && $isunknown(v_step)) known = 1'b0;
    if (v_valid === 1'b1 && v_step.idle === 1'b0 && $isunknown({v_data, v_pair})) known = 1'b0;
    if (retire_valid === 1'b1 && $isunknown(retire_task_last)) known = 1'b0;
    if (!known) begin
      errors++;
      if (errors < 20) $display("cycle %0d: unknown value on an output", cycle);
    end
  endtask

  // Hand one step to the input transform, with random gaps
  task automatic send_step(step_t s, bit given = 1'b0, vin_t data = '0);
    while ($urandom_range(
        99, 0
    ) >= valid_pct) begin
      step_valid = 1'b0;
      step = step_t'({4{$urandom}});
      next_cycle();
    end
    step_valid = 1'b1;
    step = s;
    forever begin
      logic taken;
      taken = step_ready;
      if (taken) note_accepted(s, given, data);
      next_cycle();
      if (taken) break;
    end
    step_valid = 1'b0;
    step = step_t'({4{$urandom}});
  endtask

  task automatic wait_idle();
    int waited;
    waited = 0;
    while (!idle || expected.size() != 0) begin
      next_cycle();
      waited++;
      if (waited > 1000) begin
        errors++;
        $display("cycle %0d: input transform never went idle", cycle);
        return;
      end
    end
  endtask

  // Compare the reads with the words each step did not share with its predecessor
  task automatic check_reads();
    if (reads_granted > reads_expected || reads_granted < reads_least ||
        (reads_exact && reads_granted != reads_expected)) begin
      errors++;
      $display("cycle %0d: reads granted %0d, expected %0d, at least %0d", cycle, reads_granted,
               reads_expected, reads_least);
    end else begin
      $display("cycle %0d: %0d reads, spec bound %0d, at least %0d", cycle, reads_granted,
               reads_expected, reads_least);
    end
    reads_granted = 0;
    reads_expected = 0;
    reads_least = 0;
  endtask

  task automatic fill_memory();
    for (int a = 0; a < MEM_WORDS; a++) mem[a] = spad_word_t'({4{$urandom}});
  endtask

  // One compute task over one region: passes of tiles in batch order
  task automatic run_task(mode_e mode, bit stride2, int region_base, int start_col,
                          bit shifted_start);
    int stride;
    int planes;
    int tile_cols;
    int tile_rows;
    int pixels_per_row;
    int rows;
    int row_pitch;
    int plane_pitch;
    int taps[$];
    int tiles_r[$];
    int tiles_c[$];
    bit pooled;
    bit odd_wino;
    bit phased;
    step_t s;
    step_t steps[$];
    logic [LANES-1:0] mask;

    stride = stride2 ? 2 : 1;
    phased = (mode == MODE_WINO2) && stride2;
    planes = $urandom_range(3, 1);
    tile_rows = $urandom_range(3, 1);
    tile_cols = $urandom_range(mode == MODE_WINO2 ? 12 : 5, 1);
    pooled = (mode == MODE_DIRECT) && ($urandom_range(3, 0) == 0);
    if (pooled) tile_rows = 2;
    odd_wino = (mode == MODE_WINO2) && !phased && ($urandom_range(7, 0) == 0);
    // Passes of one phase tile read the columns of the pass before
    if (phased && $urandom_range(3, 0) == 0) begin
      tile_rows = 1;
      tile_cols = 1;
    end
    mask = ($urandom_range(3, 0) == 0) ? LANES'($urandom) : '1;

    // Region geometry. A phase tile row needs 6 input rows and one more at the band's end,
    // and its best row pitch is 2 modulo 16.
    if (phased) begin
      pixels_per_row = 6 * (start_col + tile_cols) + 1;
      rows = 6 * tile_rows + 1;
    end else if (mode == MODE_WINO2) begin
      pixels_per_row = 2 * (start_col + tile_cols) + 3;
      rows = 2 * tile_rows + 2;
    end else begin
      pixels_per_row = 16 * stride * (start_col + tile_cols) + 2 + 2 * stride;
      rows = tile_rows * stride + 2;
    end
    row_pitch = pixels_per_row / 2 + 1 + $urandom_range(20, 0);
    if ($urandom_range(1, 0) == 0) row_pitch = row_pitch - row_pitch % 16 + (phased ? 18 : 20);
    plane_pitch = rows * row_pitch + $urandom_range(7, 0);

    // Taps and tile order
    if (mode == MODE_DIRECT || mode == MODE_DW) begin
      for (int t = 0; t < 9; t++) begin
        if ($urandom_range(2, 0) != 0 || t == 0) taps.push_back(t);
      end
    end else if (phased) begin
      // Phases in their pass order
      taps = '{0, 1, 2, 3};
    end else begin
      taps.push_back(0);
    end
    if (pooled) begin
      for (int c = start_col; c < start_col + tile_cols; c++) begin
        for (int r = 0; r < 2; r++) begin
          tiles_r.push_back(r);
          tiles_c.push_back(c);
        end
      end
    end else begin
      for (int r = 0; r < tile_rows; r++) begin
        for (int c = start_col; c < start_col + tile_cols; c++) begin
          tiles_r.push_back(r);
          tiles_c.push_back(c);
        end
      end
    end
    if (shifted_start) begin
      planes = 1;
      if (phased) taps = '{$urandom_range(3, 0)};
      else taps = '{(mode == MODE_DIRECT || mode == MODE_DW) ? 1 : 0};
      tiles_r = '{tiles_r[0]};
      tiles_c = '{tiles_c[0]};
    end

    for (int p = 0; p < planes; p++) begin
      foreach (taps[k]) begin
        int ky;
        int kx;
        ky = taps[k] / 3;
        kx = taps[k] % 3;
        foreach (tiles_r[t]) begin
          s = step_t'({4{$urandom}});
          s.mode = mode;
          s.fp16 = 1'b0;
          s.stride2 = stride2;
          s.lane_mask = mask;
          s.plane_base = spad_addr_t'(region_base + p * plane_pitch);
          s.row_pitch = 16'(row_pitch);
          s.idle = 1'b0;
          s.swap = (t == 0);
          s.task_last = 1'b0;
          s.sparse = 1'b0;
          s.pair_mask = '0;
          s.pair_base = '0;
          if (phased) begin
            s.ix = 13'(6 * tiles_c[t]);
            s.iy = 11'(6 * tiles_r[t]);
            s.round = 2'(taps[k]);
          end else if (mode == MODE_WINO2) begin
            s.ix = 13'(2 * tiles_c[t] + int'(odd_wino));
            s.iy = 11'(2 * tiles_r[t]);
          end else if (mode == MODE_DIRECT || mode == MODE_DW) begin
            s.ix = 13'(16 * stride * tiles_c[t] + kx);
            s.iy = 11'(stride * tiles_r[t] + ky);
          end else begin
            s.ix = 13'(16 * stride * tiles_c[t]);
            s.iy = 11'(stride * tiles_r[t]);
          end
          steps.push_back(s);
          // Rare idle steps inside a pass keep their place
          if ($urandom_range(19, 0) == 0) begin
            s.idle = 1'b1;
            s.swap = 1'b0;
            steps.push_back(s);
          end
        end
        // Pad short passes with idle steps
        for (int t = tiles_r.size(); t < int'(ACC_RMW_LAT); t++) begin
          s.idle = 1'b1;
          s.swap = 1'b0;
          steps.push_back(s);
        end
      end
    end
    steps[steps.size()-1].task_last = 1'b1;
    foreach (steps[n]) send_step(steps[n]);
  endtask

  // One sparse compute task: a pass per pair of input blocks, both planes of the pair read
  // in each step. An odd block count leaves the last pair without a second block, whose
  // plane is placed where no step may read.
  task automatic run_sparse_task(int region_base, int start_col, bit shifted_start);
    int blocks;
    int pairs;
    int tile_cols;
    int tile_rows;
    int rows;
    int row_pitch;
    int plane_pitch;
    int tiles_r[$];
    int tiles_c[$];
    logic [LANES-1:0] last_mask;
    step_t s;
    step_t steps[$];

    blocks = $urandom_range(5, 1);
    tile_rows = $urandom_range(3, 1);
    tile_cols = $urandom_range(12, 1);
    last_mask = ($urandom_range(2, 0) == 0) ? LANES'($urandom) : '1;

    // Region geometry, at the conflict-free pitches half of the time
    rows = 2 * tile_rows + 2;
    row_pitch = start_col + tile_cols + 2 + $urandom_range(20, 0);
    if ($urandom_range(1, 0) == 0) row_pitch = row_pitch - row_pitch % 16 + 20;
    plane_pitch = rows * row_pitch + $urandom_range(7, 0);
    if ($urandom_range(1, 0) == 0) plane_pitch = plane_pitch - plane_pitch % 4 + 6;

    for (int r = 0; r < tile_rows; r++) begin
      for (int c = start_col; c < start_col + tile_cols; c++) begin
        tiles_r.push_back(r);
        tiles_c.push_back(c);
      end
    end
    pairs = (blocks + 1) / 2;
    if (shifted_start) begin
      pairs   = 1;
      tiles_r = '{tiles_r[0]};
      tiles_c = '{tiles_c[0]};
    end

    for (int j = 0; j < pairs; j++) begin
      foreach (tiles_r[t]) begin
        s = step_t'({4{$urandom}});
        s.mode = MODE_WINO2;
        s.fp16 = 1'b0;
        s.stride2 = 1'b0;
        s.sparse = 1'b1;
        s.round = '0;
        s.lane_mask = (2 * j == blocks - 1) ? last_mask : '1;
        s.plane_base = spad_addr_t'(region_base + 2 * j * plane_pitch);
        if (2 * j + 1 < blocks) begin
          s.pair_base = spad_addr_t'(region_base + (2 * j + 1) * plane_pitch);
          s.pair_mask = (2 * j + 1 == blocks - 1) ? last_mask : '1;
        end else begin
          s.pair_base = spad_addr_t'(OUTSIDE_BASE + $urandom_range(OUTSIDE_SPAN - 1, 0));
          s.pair_mask = '0;
        end
        s.row_pitch = 16'(row_pitch);
        s.ix = 13'(2 * tiles_c[t]);
        s.iy = 11'(2 * tiles_r[t]);
        s.idle = 1'b0;
        s.swap = (t == 0);
        s.task_last = 1'b0;
        steps.push_back(s);
        if ($urandom_range(19, 0) == 0) begin
          s.idle = 1'b1;
          s.swap = 1'b0;
          steps.push_back(s);
        end
      end
      for (int t = tiles_r.size(); t < int'(ACC_RMW_LAT); t++) begin
        s.idle = 1'b1;
        s.swap = 1'b0;
        steps.push_back(s);
      end
    end
    steps[steps.size()-1].task_last = 1'b1;
    foreach (steps[n]) send_step(steps[n]);
  endtask

  // Pick a task of the mode: sparse F(2x2) or any other
  task automatic run_kind(mode_e mode, bit stride2, bit sparse, int region_base, int start_col,
                          bit shifted_start);
    if (sparse) run_sparse_task(region_base, start_col, shifted_start);
    else run_task(mode, stride2, region_base, start_col, shifted_start);
  endtask

  // With +sp_pct=N, N% of the INT8 tasks are sparse
  function automatic bit pick_sparse();
    return sp_pct > 0 && $urandom_range(99, 0) < sp_pct;
  endfunction

  function automatic mode_e random_mode();
    case ($urandom_range(
        4, 0
    ))
      0: return MODE_DIRECT;
      1: return MODE_DW;
      2: return MODE_CONV1;
      3: return MODE_MATMUL;
      default: return MODE_WINO2;
    endcase
  endfunction

  task automatic apply_reset();
    rst_n = 1'b0;
    step_valid = 1'b0;
    reads_granted = 0;
    reads_expected = 0;
    reads_least = 0;
    clear = 1'b0;
    expected.delete();
    retire_expected.delete();
    have_previous = 1'b0;
    repeat (3) next_cycle();
    rst_n = 1'b1;
  endtask

  // Random tasks of every INT8 mode. With +s2_pct=N, N% of the F(2x2) tasks are stride-2
  // phase tiles.
  task automatic run_random(int tasks);
    for (int n = 0; n < tasks; n++) begin
      mode_e mode;
      bit stride2;
      bit sparse;
      int base;
      int start_col;
      mode = random_mode();
      if (mode == MODE_WINO2) stride2 = s2_pct > 0 && $urandom_range(99, 0) < s2_pct;
      else stride2 = $urandom_range(2, 0) == 0;
      sparse = pick_sparse();
      if (sparse) begin
        mode = MODE_WINO2;
        stride2 = 1'b0;
      end
      base = $urandom_range(20000, 0);
      start_col = $urandom_range(3, 0);
      if (n % 25 == 0) begin
        $display("cycle %0d: task %0d of %0d, mode %0d stride2 %0d sparse %0d", cycle, n, tasks,
                 mode, stride2, sparse);
      end
      run_kind(mode, stride2, sparse, base, start_col, 1'b0);
      case ($urandom_range(
          5, 0
      ))
        0: begin
          // Reload the region between two tasks whose windows overlap
          run_kind(mode, stride2, sparse, base, start_col, 1'b1);
          wait_idle();
          fill_memory();
          run_kind(mode, stride2, sparse, base, start_col + 1, 1'b1);
        end
        1: begin
          wait_idle();
          clear = 1'b1;
          next_cycle();
          clear = 1'b0;
          have_previous = 1'b0;
        end
        default: ;
      endcase
      if (n == tasks / 2) begin
        // Reset with reads in flight
        wait_idle();
        check_reads();
        fork
          run_kind(mode, stride2, sparse, base, start_col, 1'b0);
          begin
            repeat ($urandom_range(12, 2)) @(posedge clk);
          end
        join_any
        disable fork;
        $display("cycle %0d: reset in mid-traffic", cycle);
        apply_reset();
      end
    end
  endtask

  // Long passes with every grant to measure the step rate
  task automatic run_rate();
    int first_cycle;
    int accepted_before;
    int outputs_before;
    mode_e modes[4];
    modes = '{MODE_DIRECT, MODE_WINO2, MODE_CONV1, MODE_DIRECT};
    foreach (modes[m]) begin
      step_t s;
      int tiles;
      bit stride2;
      tiles   = 64;
      stride2 = (m == 3);
      wait_idle();
      first_cycle = cycle;
      outputs_before = steps_out;
      accepted_before = steps_accepted;
      for (int t = 0; t < tiles; t++) begin
        s = '0;
        s.mode = modes[m];
        s.stride2 = stride2;
        s.lane_mask = '1;
        s.plane_base = spad_addr_t'(1000);
        s.row_pitch = 16'(20 + 16 * 66);
        if (modes[m] == MODE_WINO2) begin
          s.ix = 13'(2 * t);
          s.iy = 11'(2);
        end else begin
          s.ix = 13'(16 * (stride2 ? 2 : 1) * t + 1);
          s.iy = 11'(1);
        end
        s.swap = (t == 0);
        s.task_last = (t == tiles - 1);
        send_step(s);
      end
      wait_idle();
      $display("rate: mode %0d stride2 %0d, %0d steps in %0d cycles", modes[m], stride2,
               steps_accepted - accepted_before, cycle - first_cycle);
      if (steps_out - outputs_before != tiles || cycle - first_cycle > tiles + 12) begin
        errors++;
        $display("rate below one step a cycle");
      end
    end
  endtask

  // Stride-2 F(2x2) passes of 63 phase tiles (3 tile rows of 21) at a row pitch of 2 modulo
  // 16 with every grant: one step a cycle, 16 reads at a tile row's first tile and 12 after
  task automatic run_rate_phase();
    localparam int TILE_ROWS = 3;
    localparam int TILE_COLS = 21;
    for (int phase = 0; phase < 4; phase++) begin
      int first_cycle;
      int outputs_before;
      wait_idle();
      first_cycle = cycle;
      outputs_before = steps_out;
      for (int t = 0; t < TILE_ROWS * TILE_COLS; t++) begin
        step_t s;
        s = '0;
        s.mode = MODE_WINO2;
        s.stride2 = 1'b1;
        s.round = 2'(phase);
        s.lane_mask = '1;
        s.plane_base = spad_addr_t'(3000);
        s.row_pitch = 16'(16 * 5 + 2);
        s.ix = 13'(6 * (t % TILE_COLS));
        s.iy = 11'(6 * (t / TILE_COLS));
        s.swap = (t == 0);
        s.task_last = (t == TILE_ROWS * TILE_COLS - 1);
        send_step(s);
      end
      wait_idle();
      $display("rate: stride-2 F(2x2) phase %0d, %0d steps in %0d cycles", phase,
               steps_out - outputs_before, cycle - first_cycle);
      if (steps_out - outputs_before != TILE_ROWS * TILE_COLS ||
          cycle - first_cycle > TILE_ROWS * TILE_COLS + 12) begin
        errors++;
        $display("rate below one step a cycle");
      end
      check_reads();
    end
  endtask

  // Sparse passes of 64 tiles (2 tile rows of 32) over two full pairs and an odd last
  // pair, at an IN row pitch of 4 modulo 16 and a plane pitch of 2 modulo 4 with every
  // grant: one step a cycle, 16 reads at a tile row's first tile and 8 after
  task automatic run_rate_sparse();
    localparam int TILE_ROWS = 2;
    localparam int TILE_COLS = 32;
    localparam int PAIRS = 3;
    localparam int ROW_PITCH = 16 * 3 + 4;
    localparam int PLANE_PITCH = (2 * TILE_ROWS + 2) * ROW_PITCH + 2;
    int first_cycle;
    int outputs_before;
    wait_idle();
    first_cycle = cycle;
    outputs_before = steps_out;
    for (int j = 0; j < PAIRS; j++) begin
      for (int t = 0; t < TILE_ROWS * TILE_COLS; t++) begin
        step_t s;
        s = '0;
        s.mode = MODE_WINO2;
        s.sparse = 1'b1;
        s.lane_mask = '1;
        s.plane_base = spad_addr_t'(2000 + 2 * j * PLANE_PITCH);
        if (j < PAIRS - 1) begin
          s.pair_base = spad_addr_t'(2000 + (2 * j + 1) * PLANE_PITCH);
          s.pair_mask = '1;
        end else begin
          s.pair_base = spad_addr_t'(OUTSIDE_BASE);
          s.pair_mask = '0;
        end
        s.row_pitch = 16'(ROW_PITCH);
        s.ix = 13'(2 * (t % TILE_COLS));
        s.iy = 11'(2 * (t / TILE_COLS));
        s.swap = (t == 0);
        s.task_last = (j == PAIRS - 1) && (t == TILE_ROWS * TILE_COLS - 1);
        send_step(s);
      end
    end
    wait_idle();
    $display("rate: sparse F(2x2), %0d steps of %0d pairs in %0d cycles",
             steps_out - outputs_before, PAIRS, cycle - first_cycle);
    if (steps_out - outputs_before != PAIRS * TILE_ROWS * TILE_COLS ||
        cycle - first_cycle > PAIRS * TILE_ROWS * TILE_COLS + 12) begin
      errors++;
      $display("rate below one step a cycle");
    end
    check_reads();
  endtask

  // Read a case: scratchpad words, then steps with the expected V of each working step
  task automatic load_case(string path);
    string title;
    int fd;
    int count;
    int address;
    spad_word_t word;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open case %s", path);
      $finish;
    end
    for (int a = 0; a < MEM_WORDS; a++) mem[a] = '0;
    if ($fgets(title, fd) == 0 || title.substr(0, 0) != "#") begin
      $display("TEST FAILED: case %s has no title line", path);
      $finish;
    end
    if ($fscanf(fd, " words %d", count) != 1) begin
      $display("TEST FAILED: case %s has no word count", path);
      $finish;
    end
    for (int n = 0; n < count; n++) begin
      if ($fscanf(fd, " %d %h", address, word) != 2) begin
        $display("TEST FAILED: case %s ends inside its words", path);
        $finish;
      end
      mem[address] = word;
    end
    if ($fscanf(fd, " steps %d", count) != 1) begin
      $display("TEST FAILED: case %s has no step count", path);
      $finish;
    end
    for (int n = 0; n < count; n++) begin
      int field[11];
      step_t s;
      vin_t data;
      if ($fscanf(
              fd,
              " %d %d %d %d %d %d %d %d %d %d %d",
              field[0],
              field[1],
              field[2],
              field[3],
              field[4],
              field[5],
              field[6],
              field[7],
              field[8],
              field[9],
              field[10]
          ) != 11) begin
        $display("TEST FAILED: case %s ends inside step %0d", path, n);
        $finish;
      end
      s = step_t'({4{$urandom}});
      s.sparse = 1'b0;
      s.pair_mask = '0;
      s.pair_base = '0;
      s.mode = mode_e'(field[0]);
      s.fp16 = 1'b1;
      s.stride2 = field[1][0];
      s.round = 2'(field[2]);
      s.lane_mask = LANES'(field[3]);
      s.plane_base = spad_addr_t'(field[4]);
      s.row_pitch = 16'(field[5]);
      s.ix = 13'(field[6]);
      s.iy = 11'(field[7]);
      s.swap = field[8][0];
      s.task_last = field[9][0];
      s.idle = field[10][0];
      data = '0;
      if (!s.idle) begin
        for (int g = 0; g < GROUPS; g++) begin
          for (int i = 0; i < LANES; i++) begin
            if ($fscanf(fd, " %h", data[g][i]) != 1) begin
              $display("TEST FAILED: case %s ends inside the V of step %0d", path, n);
              $finish;
            end
          end
        end
      end
      case_steps.push_back(s);
      case_data.push_back(data);
    end
    $fclose(fd);
    $display("case %s: %0d steps", path, case_steps.size());
  endtask

  // Send the case's tasks; with +mix an INT8 task runs before some of them without a pause
  // (before every one with +sp_pct), and with +rate each task must keep up with one FP16
  // step every FP_STEP_CYCLES
  task automatic run_case();
    int task_number;
    int first_cycle;
    int task_steps;
    task_number = 0;
    task_steps  = 0;
    while (case_steps.size() != 0) begin
      step_t s;
      vin_t  data;
      if (task_steps == 0) begin
        if (mix && (sp_pct > 0 || $urandom_range(1, 0) == 0)) begin
          mode_e mode;
          bit sparse;
          mode   = random_mode();
          sparse = pick_sparse();
          run_kind(sparse ? MODE_WINO2 : mode, 1'b0, sparse, $urandom_range(20000, 0),
                   $urandom_range(3, 0), 1'b0);
        end
        if (rate_check) wait_idle();
        first_cycle = cycle;
      end
      if (reset_mid && task_number == 1 && task_steps == 0) begin
        // Reset with this task's reads and transforms in flight, then drop the rest of it
        step_t task_steps_q[$];
        vin_t  task_data_q [$];
        do begin
          task_steps_q.push_back(case_steps.pop_front());
          task_data_q.push_back(case_data.pop_front());
        end while (!task_steps_q[$].task_last && case_steps.size() != 0);
        fork
          foreach (task_steps_q[n]) send_step(task_steps_q[n], 1'b1, task_data_q[n]);
          begin
            repeat ($urandom_range(40, 3)) @(posedge clk);
          end
        join_any
        disable fork;
        $display("cycle %0d: reset in mid-traffic", cycle);
        apply_reset();
        task_number++;
        continue;
      end
      s = case_steps.pop_front();
      data = case_data.pop_front();
      send_step(s, 1'b1, data);
      task_steps++;
      if (s.task_last) begin
        if (rate_check) begin
          wait_idle();
          $display("rate: task %0d mode %0d stride2 %0d, %0d FP16 steps in %0d cycles",
                   task_number, s.mode, s.stride2, task_steps, cycle - first_cycle);
          if (cycle - first_cycle > int'(FP_STEP_CYCLES) * task_steps + rate_slack) begin
            errors++;
            $display("rate below one FP16 step every %0d cycles", FP_STEP_CYCLES);
          end
        end
        task_number++;
        task_steps = 0;
      end
    end
  endtask

  initial begin
    string test;
    string case_path;
    int tasks;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("tasks=%d", tasks)) tasks = 60;
    if (!$value$plusargs("grant_pct=%d", grant_pct)) grant_pct = 80;
    if (!$value$plusargs("valid_pct=%d", valid_pct)) valid_pct = 85;
    four_state = $test$plusargs("four_state");
    mix = $test$plusargs("mix");
    reset_mid = $test$plusargs("reset_mid");
    rate_check = $test$plusargs("rate");
    if (!$value$plusargs("rate_slack=%d", rate_slack)) rate_slack = 16;
    if (!$value$plusargs("s2_pct=%d", s2_pct)) s2_pct = 0;
    if (!$value$plusargs("sp_pct=%d", sp_pct)) sp_pct = 0;
    reads_exact = (test == "rate") || (test == "rate_phase") || (test == "rate_sparse") ||
        $test$plusargs("rate");
    lanes_n = LANES;
    groups_n = GROUPS;
    wino_n = 4;
    cycle = 0;
    errors = 0;
    checked = 0;
    steps_accepted = 0;
    steps_out = 0;
    retired = 0;
    outside_reads = 0;
    sparse_checked = 0;
    single_checked = 0;
    reads_granted = 0;
    reads_expected = 0;
    reads_least = 0;
    have_previous = 1'b0;
    step = '0;

    // Confirm that the run is four-state: the window register starts at X
    #1;
    if (four_state) begin
`ifdef VERILATOR
      $display("note: Verilator runs in two states, so +four_state checks only known outputs");
`else
      if (!$isunknown(v_step)) begin
        $display("TEST FAILED: +four_state given, but the design did not start at X");
        $finish;
      end
`endif
    end
    fill_memory();
    apply_reset();
    $display("test %s started: grant %0d%%, valid %0d%%, %s", test, grant_pct, valid_pct,
             four_state ? "four-state" : "two-state");
    if (test == "random") begin
      run_random(tasks);
    end else if (test == "rate") begin
      run_rate();
    end else if (test == "rate_phase") begin
      run_rate_phase();
    end else if (test == "rate_sparse") begin
      run_rate_sparse();
    end else if (test == "case") begin
      if (!$value$plusargs("case=%s", case_path)) begin
        $display("TEST FAILED: +test=case needs +case=<file>");
        $finish;
      end
      load_case(case_path);
      run_case();
    end else begin
      $display("TEST FAILED: unknown test %s", test);
      $finish;
    end
    wait_idle();
    if (expected.size() != 0 || retire_expected.size() != 0) begin
      errors++;
      $display("%0d steps never came out", expected.size());
    end
    if (checked == 0) begin
      errors++;
      $display("nothing was checked");
    end
    check_reads();
    $display("checked %0d windows of %0d steps, %0d retired, %0d reads outside the planes",
             checked, steps_out, retired, outside_reads);
    $display("checked %0d sparse windows, %0d of them without a second block", sparse_checked,
             single_checked);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
