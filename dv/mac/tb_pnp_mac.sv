// MAC array testbench

module tb_pnp_mac;
  import pnp_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned TILES_MAX = 8;
  localparam int unsigned BLOCKS_MAX = 4;

  typedef struct {
    int due;
    step_t step;
    psums_t data;
  } expect_t;

  logic clk;
  logic rst_n;
  logic v_valid;
  step_t v_step;
  vin_t v_data;
  vpair_t v_pair;
  logic wset_valid;
  logic [3:0] wset_group;
  logic wset_all;
  wset_t wset_data;
  wsel_t wset_sel;
  logic swapped;
  logic p_valid;
  step_t p_step;
  psums_t p_data;
  logic busy;
  logic clear;
  logic idle;

  // Loop bounds held in variables so that the simulator compiles loops instead of unrolling them
  int lanes_n;
  int groups_n;
  int kernel_n;
  int wino_n;
  int wino_out_n;

  int cycle;
  int errors;
  int checked;
  int swaps_seen;
  int sparse_steps;
  int busy_cycles;
  int busy_expected;
  int busy_due[$];
  string gap_step;
  string vector_dir;
  int extra_gap_pct;
  int sparse_pct;
  step_t last_step;
  vin_t last_data;
  vpair_t last_pair;
  expect_t expected[$];
  wset_t model_shadow[GROUPS];
  wset_t model_active[GROUPS];
  wsel_t model_shadow_sel[GROUPS];
  wsel_t model_active_sel[GROUPS];
  int swap_due[$];

  // Accumulate test state
  logic signed [7:0] image[BLOCKS_MAX][4][16*TILES_MAX+2][LANES];
  logic signed [7:0] kernel[BLOCKS_MAX][LANES][LANES][3][3];
  logic pair_select[BLOCKS_MAX/2][LANES][LANES];
  logic signed [ACC_W-1:0] acc[TILES_MAX][GROUPS][LANES];

  pnp_mac dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_v_valid(v_valid),
      .i_v_step(v_step),
      .i_v_data(v_data),
      .i_v_pair(v_pair),
      .i_wset_valid(wset_valid),
      .i_wset_group(wset_group),
      .i_wset_all(wset_all),
      .i_wset_data(wset_data),
      .i_wset_sel(wset_sel),
      .o_swapped(swapped),
      .o_p_valid(p_valid),
      .o_p_step(p_step),
      .o_p_data(p_data),
      .o_busy(busy),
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

  // A set select takes lane i of block 2j+1 in place of block 2j
  function automatic psum_t reference_sum(wset_t weights, wsel_t selects, opnd_t [LANES-1:0] data,
                                          elem_t [LANES-1:0] pair, int o);
    longint sum;
    sum = 0;
    for (int i = 0; i < lanes_n; i++) begin
      sum += longint'(wreg_t'(weights[o][i][WREG_W-1:0])) *
          longint'(selects[o][i] ? pair[i] : elem_t'(data[i][ELEM_W-1:0]));
    end
    return psum_t'(sum);
  endfunction

  // Sign-extend INT8-mode operands to the array's operand width
  function automatic opnd_t extend_elem(elem_t value);
    return opnd_t'(32'(value));
  endfunction

  function automatic opnd_t extend_weight(wreg_t value);
    return opnd_t'(32'(value));
  endfunction

  function automatic elem_t random_elem();
    int pick;
    pick = $urandom_range(9, 0);
    if (pick == 0) return elem_t'(-(1 << (ELEM_W - 1)));
    if (pick == 1) return elem_t'((1 << (ELEM_W - 1)) - 1);
    return elem_t'($urandom);
  endfunction

  // Transformed input of a sparse step: 10 bits, often at its ends
  function automatic elem_t random_v();
    int pick;
    pick = $urandom_range(9, 0);
    if (pick == 0) return -elem_t'(512);
    if (pick == 1) return elem_t'(510);
    return elem_t'($urandom_range(1022, 0)) - elem_t'(512);
  endfunction

  function automatic wreg_t random_weight();
    int pick;
    pick = $urandom_range(9, 0);
    if (pick == 0) return wreg_t'(-(1 << (WREG_W - 1)));
    if (pick == 1) return wreg_t'((1 << (WREG_W - 1)) - 1);
    return wreg_t'($urandom);
  endfunction

  // Draw every bit of a step
  function automatic step_t random_step();
    logic [$bits(step_t)-1:0] raw;
    for (int i = 0; i < $bits(step_t); i += 32) raw[i+:32] = $urandom;
    return step_t'(raw);
  endfunction

  // Drive nothing in the coming cycle. The step lines between steps are quiet (swap
  // low), held at the last step as the input transform's output register holds them,
  // or random.
  task automatic quiet_inputs();
    v_valid = 1'b0;
    if (gap_step == "held") begin
      v_step = last_step;
      v_data = last_data;
      v_pair = last_pair;
    end else if (gap_step == "random") begin
      v_step = random_step();
      v_data = vin_t'({GROUPS * LANES{$urandom}});
    end else begin
      v_step = step_t'($urandom);
      v_step.swap = 1'b0;
      v_data = vin_t'({GROUPS * LANES{$urandom}});
    end
    wset_valid = 1'b0;
    wset_group = 4'($urandom);
    wset_all   = 1'($urandom_range(1, 0));
    wset_data  = wset_t'({LANES * LANES{$urandom}});
    wset_sel   = '0;
    if (gap_step != "held") v_pair = '0;

    // Draw the sparse lines only in sparse runs, so that other runs keep their stimulus
    if (sparse_pct > 0) begin
      wset_sel = wsel_t'({$urandom, $urandom});
      if (gap_step != "held") v_pair = vpair_t'({GROUPS * LANES{$urandom}});
    end
    clear = 1'b0;
  endtask

  // Advance one cycle, check the outputs of the new cycle
  task automatic next_cycle();
    @(posedge clk);
    #1;
    cycle++;
    check_outputs();
    check_busy();
  endtask

  // Expect o_busy in every cycle of a working step: one in INT8, four in FP16
  task automatic check_busy();
    bit due;
    due = busy_due.size() != 0 && busy_due[0] == cycle;
    if (due) void'(busy_due.pop_front());
    busy_cycles += busy;
    busy_expected += due;
    if (busy !== due) begin
      errors++;
      if (errors < 20) $display("cycle %0d: o_busy %0b, expected %0b", cycle, busy, due);
    end
  endtask

  task automatic check_outputs();
    expect_t head;
    if (swapped) begin
      swaps_seen++;
      if (swap_due.size() == 0 || swap_due[0] != cycle) begin
        errors++;
        $display("cycle %0d: o_swapped without a swap step", cycle);
      end
    end
    if (swap_due.size() != 0 && swap_due[0] == cycle) begin
      void'(swap_due.pop_front());
      if (!swapped) begin
        errors++;
        $display("cycle %0d: swap step gave no o_swapped", cycle);
      end
    end
    if (expected.size() != 0 && expected[0].due < cycle) begin
      errors++;
      $display("cycle %0d: step due at %0d never came out", cycle, expected[0].due);
      void'(expected.pop_front());
    end
    if (!p_valid) begin
      if (expected.size() != 0 && expected[0].due == cycle) begin
        errors++;
        $display("cycle %0d: o_p_valid low at the fixed latency", cycle);
        void'(expected.pop_front());
      end
      return;
    end
    if (expected.size() == 0 || expected[0].due != cycle) begin
      errors++;
      $display("cycle %0d: unexpected o_p_valid", cycle);
      return;
    end
    head = expected.pop_front();
    if (p_step != head.step) begin
      errors++;
      $display("cycle %0d: step mismatch", cycle);
    end
    if (!head.step.idle) begin
      for (int g = 0; g < groups_n; g++) begin
        for (int o = 0; o < lanes_n; o++) begin
          if (p_data[g][o] !== head.data[g][o]) begin
            errors++;
            if (errors < 20) begin
              $display("cycle %0d: group %0d lane %0d got %08h expected %08h", cycle, g, o,
                       p_data[g][o], head.data[g][o]);
            end
          end
        end
      end
      checked++;
    end
    accumulate(head.step);
  endtask

  // Add the sums of a finished step into the testbench accumulator
  task automatic accumulate(step_t step);
    int tile;
    if (step.idle) return;
    tile = int'(step.row);
    for (int g = 0; g < groups_n; g++) begin
      for (int o = 0; o < lanes_n; o++) begin
        if (step.add) begin
          acc[tile][g][o] = acc[tile][g][o] + ACC_W'(p_data[g][o]);
        end else begin
          acc[tile][g][o] = ACC_W'(p_data[g][o]);
        end
      end
    end
  endtask

  function automatic bit active_selects_set();
    for (int g = 0; g < groups_n; g++) begin
      if (model_active_sel[g] != '0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Record a step driven in this cycle against the model weights
  task automatic model_step();
    expect_t entry;
    if (v_valid && !v_step.idle && v_step.swap) begin
      for (int g = 0; g < groups_n; g++) begin
        model_active[g] = model_shadow[g];
        model_active_sel[g] = model_shadow_sel[g];
      end
      swap_due.push_back(cycle + 1);
    end
    if (v_valid) begin
      last_step  = v_step;
      last_data  = v_data;
      last_pair  = v_pair;
      entry.due  = cycle + MAC_LAT;
      entry.step = v_step;
      for (int g = 0; g < groups_n; g++) begin
        for (int o = 0; o < lanes_n; o++) begin
          entry.data[g][o] =
              reference_sum(model_active[g], model_active_sel[g], v_data[g], v_pair[g], o);
        end
      end
      expected.push_back(entry);
      if (!v_step.idle) busy_due.push_back(cycle + 1);
      if (!v_step.idle && !v_step.fp16 && active_selects_set()) sparse_steps++;
    end
    if (wset_valid) begin
      for (int g = 0; g < groups_n; g++) begin
        if (wset_all || wset_group == 4'(g)) begin
          model_shadow[g] = wset_data;
          model_shadow_sel[g] = wset_sel;
        end
      end
    end
  endtask

  task automatic drain();
    for (int n = 0; n < MAC_LAT_FP + 2; n++) begin
      quiet_inputs();
      next_cycle();
    end
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    quiet_inputs();
    expected.delete();
    swap_due.delete();
    busy_due.delete();
    repeat (3) next_cycle();
    rst_n = 1'b1;
  endtask

  // Fill every shadow set with a broadcast write
  task automatic fill_all_shadows();
    quiet_inputs();
    wset_valid = 1'b1;
    wset_all   = 1'b1;
    for (int o = 0; o < lanes_n; o++) begin
      for (int i = 0; i < lanes_n; i++) wset_data[o][i] = extend_weight(random_weight());
    end
    if (sparse_pct > 0 && $urandom_range(99, 0) >= sparse_pct) wset_sel = '0;
    model_step();
    next_cycle();
  endtask

  // Random steps, swaps and shadow writes
  task automatic run_random(int steps);
    int sent;
    bit filled;
    filled = 1'b0;
    sent   = 0;
    fill_all_shadows();
    while (sent < steps) begin
      quiet_inputs();
      if ($urandom_range(99, 0) < 75 || !filled) begin
        v_valid = 1'b1;
        v_step.fp16 = 1'b0;
        v_step.idle = filled && ($urandom_range(9, 0) == 0);
        v_step.swap = !v_step.idle && ($urandom_range(99, 0) < 12 || !filled);
        filled = 1'b1;
        for (int g = 0; g < groups_n; g++) begin
          for (int i = 0; i < lanes_n; i++) v_data[g][i] = extend_elem(random_elem());
        end

        // Give half the steps of a sparse run transformed inputs of both blocks
        if (sparse_pct > 0 && $urandom_range(1, 0) == 1) begin
          for (int g = 0; g < groups_n; g++) begin
            for (int i = 0; i < lanes_n; i++) begin
              v_data[g][i] = extend_elem(random_v());
              v_pair[g][i] = random_v();
            end
          end
        end
        sent++;
      end
      if (!(v_valid && v_step.swap) && $urandom_range(99, 0) < 30) begin
        wset_valid = 1'b1;
        wset_all   = ($urandom_range(3, 0) == 0);
        for (int o = 0; o < lanes_n; o++) begin
          for (int i = 0; i < lanes_n; i++) wset_data[o][i] = extend_weight(random_weight());
        end
        if (sparse_pct > 0 && $urandom_range(99, 0) >= sparse_pct) wset_sel = '0;
      end
      model_step();
      next_cycle();
      if (sent == steps / 3) begin
        // Clear at an idle point, then keep going on the same weights
        drain();
        if (!idle) begin
          errors++;
          $display("cycle %0d: not idle after draining", cycle);
        end
        quiet_inputs();
        clear = 1'b1;
        next_cycle();
        sent++;
      end
      if (sent == 2 * steps / 3) begin
        // Reset with steps in flight, then refill the weights
        $display("cycle %0d: reset in mid-traffic", cycle);
        apply_reset();
        fill_all_shadows();
        quiet_inputs();
        v_valid = 1'b1;
        v_step.fp16 = 1'b0;
        v_step.idle = 1'b0;
        v_step.swap = 1'b1;
        for (int g = 0; g < groups_n; g++) begin
          for (int i = 0; i < lanes_n; i++) v_data[g][i] = extend_elem(random_elem());
        end
        model_step();
        next_cycle();
        sent += 2;
      end
    end
    drain();
  endtask

  // Pick an INT8 image and kernels for the accumulate test
  task automatic random_layer(int blocks, int tiles, bit winograd);
    for (int b = 0; b < blocks; b++) begin
      for (int y = 0; y < wino_n; y++) begin
        for (int x = 0; x < 16 * TILES_MAX + 2; x++) begin
          for (int i = 0; i < lanes_n; i++) image[b][y][x][i] = 8'($urandom);
        end
      end
      for (int o = 0; o < lanes_n; o++) begin
        for (int i = 0; i < lanes_n; i++) begin
          for (int ky = 0; ky < kernel_n; ky++) begin
            for (int kx = 0; kx < kernel_n; kx++) kernel[b][o][i][ky][kx] = 8'($urandom);
          end
        end
      end
    end
    if ($urandom_range(3, 0) == 0) begin
      // Extreme values stress the widths
      for (int b = 0; b < blocks; b++) begin
        for (int y = 0; y < wino_n; y++) begin
          for (int x = 0; x < 16 * TILES_MAX + 2; x++) begin
            for (int i = 0; i < lanes_n; i++)
            image[b][y][x][i] = (((x + y + i) & 1) != 0) ? 8'sd127 : -8'sd128;
          end
        end
        for (int o = 0; o < lanes_n; o++) begin
          for (int i = 0; i < lanes_n; i++) begin
            for (int ky = 0; ky < kernel_n; ky++) begin
              for (int kx = 0; kx < kernel_n; kx++) kernel[b][o][i][ky][kx] = -8'sd128;
            end
          end
        end
      end
    end
    $display("layer: %0d input blocks, %0d tiles, %s", blocks, tiles,
             winograd ? "F(2x2)" : "direct");
  endtask

  // Winograd weights of one position: (2G) g (2G)^T
  function automatic wreg_t winograd_weight(int b, int o, int i, int r, int c);
    int two_g[4][3];
    int sum;
    two_g = '{'{2, 0, 0}, '{1, 1, 1}, '{1, -1, 1}, '{0, 0, 2}};
    sum   = 0;
    for (int ky = 0; ky < kernel_n; ky++) begin
      for (int kx = 0; kx < kernel_n; kx++) begin
        sum += two_g[r][ky] * int'(kernel[b][o][i][ky][kx]) * two_g[c][kx];
      end
    end
    return wreg_t'(sum);
  endfunction

  // Winograd input of one position: B^T d B on raw INT8 pixels
  function automatic elem_t winograd_input(int b, int tile, int i, int r, int c);
    int bt  [4][4];
    int sum;
    bt  = '{'{1, 0, -1, 0}, '{0, 1, 1, 0}, '{0, -1, 1, 0}, '{0, 1, 0, -1}};
    sum = 0;
    for (int y = 0; y < wino_n; y++) begin
      for (int x = 0; x < wino_n; x++) begin
        sum += bt[r][y] * int'(image[b][y][2*tile+x][i]) * bt[c][x];
      end
    end
    return elem_t'(sum);
  endfunction

  // Prune a layer for sparse passes: lane k of output o keeps the kernel of one block of
  // each pair, so the pair's Winograd weights fit one set and the layer stays a plain
  // convolution. A pair without a second block keeps its first.
  task automatic prune_layer(int blocks);
    for (int j = 0; j < (blocks + 1) / 2; j++) begin
      for (int o = 0; o < lanes_n; o++) begin
        for (int i = 0; i < lanes_n; i++) begin
          pair_select[j][o][i] = (2 * j + 1 < blocks) && $urandom_range(1, 0) == 1;
          for (int ky = 0; ky < kernel_n; ky++) begin
            for (int kx = 0; kx < kernel_n; kx++) begin
              kernel[2*j+!pair_select[j][o][i]][o][i][ky][kx] = 8'sd0;
            end
          end
        end
      end
    end
  endtask

  // Write the shadow sets of one pass over a few cycles, then issue its steps.
  // A sparse pass takes pair b, blocks 2b and 2b+1.
  task automatic run_pass(int b, int tap, int tiles, bit winograd, bit first, bit sparse = 1'b0,
                          int blocks = 0);
    int writes;
    int written;
    int issued;
    writes  = winograd ? GROUPS : 1;
    written = 0;
    issued  = 0;
    while (written < writes || issued < tiles || issued < ACC_RMW_LAT) begin
      quiet_inputs();
      if (written < writes && $urandom_range(3, 0) != 0) begin
        wset_valid = 1'b1;
        wset_all   = !winograd;
        wset_group = 4'(written);
        wset_sel   = '0;
        for (int o = 0; o < lanes_n; o++) begin
          for (int i = 0; i < lanes_n; i++) begin
            if (sparse) begin
              wset_sel[o][i] = pair_select[b][o][i];
              wset_data[o][i] = extend_weight(
                  winograd_weight(2 * b + pair_select[b][o][i], o, i, written / 4, written % 4));
            end else if (winograd) begin
              wset_data[o][i] = extend_weight(winograd_weight(b, o, i, written / 4, written % 4));
            end else begin
              wset_data[o][i] = extend_weight(wreg_t'(kernel[b][o][i][tap/3][tap%3]));
            end
          end
        end
        written++;
      end else if (written == writes && (issued > 0 || !wset_valid)) begin
        // Steps of the pass, padded with idle steps up to the row spacing
        v_valid = 1'b1;
        v_step.fp16 = 1'b0;
        v_step.idle = (issued >= tiles);
        v_step.swap = (issued == 0);
        v_step.add = !first;
        v_step.row = 6'(issued);
        for (int g = 0; g < groups_n; g++) begin
          for (int i = 0; i < lanes_n; i++) begin
            if (sparse) begin
              v_data[g][i] = extend_elem(winograd_input(2 * b, issued, i, g / 4, g % 4));
              v_pair[g][i] = (2 * b + 1 < blocks) ?
                  winograd_input(2 * b + 1, issued, i, g / 4, g % 4) : elem_t'(0);
            end else if (winograd) begin
              v_data[g][i] = extend_elem(winograd_input(b, issued, i, g / 4, g % 4));
            end else begin
              v_data[g][i] = extend_elem(elem_t'(image[b][tap/3][16*issued+g+tap%3][i]));
            end
          end
        end
        issued++;
      end
      model_step();
      next_cycle();
    end
  endtask

  // Sum several passes and compare with a direct convolution. Sparse runs add pruned
  // layers, one pass per pair of input blocks.
  task automatic run_accumulate(int layers);
    for (int layer = 0; layer < layers; layer++) begin
      int blocks;
      int tiles;
      bit winograd;
      bit sparse;
      blocks = $urandom_range(BLOCKS_MAX, 1);
      tiles = $urandom_range(TILES_MAX, 1);
      winograd = 1'($urandom_range(1, 0));
      sparse = sparse_pct > 0 && $urandom_range(99, 0) < sparse_pct;
      if (sparse) winograd = 1'b1;
      random_layer(blocks, tiles, winograd);
      if (sparse) begin
        prune_layer(blocks);
        $display("layer: pruned to %0d pairs of input blocks", (blocks + 1) / 2);
        for (int j = 0; j < (blocks + 1) / 2; j++) begin
          run_pass(j, 0, tiles, 1'b1, j == 0, 1'b1, blocks);
        end
      end else begin
        for (int b = 0; b < blocks; b++) begin
          for (int tap = 0; tap < (winograd ? 1 : 9); tap++) begin
            run_pass(b, tap, tiles, winograd, (b == 0) && (tap == 0));
          end
        end
      end
      drain();
      compare_layer(blocks, tiles, winograd);
    end
  endtask

  task automatic compare_layer(int blocks, int tiles, bit winograd);
    int at[2][4];
    at = '{'{1, 1, 1, 0}, '{0, 1, -1, -1}};
    for (int t = 0; t < tiles; t++) begin
      for (int o = 0; o < lanes_n; o++) begin
        if (winograd) begin
          for (int a = 0; a < wino_out_n; a++) begin
            for (int c = 0; c < wino_out_n; c++) begin
              longint transformed;
              longint direct;
              transformed = 0;
              for (int r = 0; r < wino_n; r++) begin
                for (int s = 0; s < wino_n; s++) begin
                  transformed += at[a][r] * acc[t][4*r+s][o] * at[c][s];
                end
              end
              direct = 0;
              for (int b = 0; b < blocks; b++) begin
                for (int i = 0; i < lanes_n; i++) begin
                  for (int ky = 0; ky < kernel_n; ky++) begin
                    for (int kx = 0; kx < kernel_n; kx++) begin
                      direct += longint'(kernel[b][o][i][ky][kx]) *
                          longint'(image[b][a+ky][2*t+c+kx][i]);
                    end
                  end
                end
              end
              if (transformed != 4 * direct) begin
                errors++;
                $display("tile %0d pixel (%0d, %0d) lane %0d: 4*direct %0d, Winograd %0d", t, c, a,
                         o, 4 * direct, transformed);
              end
              checked++;
            end
          end
        end else begin
          for (int g = 0; g < groups_n; g++) begin
            longint direct;
            direct = 0;
            for (int b = 0; b < blocks; b++) begin
              for (int i = 0; i < lanes_n; i++) begin
                for (int ky = 0; ky < kernel_n; ky++) begin
                  for (int kx = 0; kx < kernel_n; kx++) begin
                    direct += longint'(kernel[b][o][i][ky][kx]) *
                        longint'(image[b][ky][16*t+g+kx][i]);
                  end
                end
              end
            end
            if (longint'(acc[t][g][o]) != direct) begin
              errors++;
              $display("tile %0d pixel %0d lane %0d: direct %0d, array %0d", t, g, o, direct,
                       acc[t][g][o]);
            end
            checked++;
          end
        end
      end
    end
  endtask


  // Drive the records of a vector file from the Python reference: weight
  // writes, steps with their expected sums, clears and resets. FP16 steps keep
  // FP_STEP_CYCLES apart, and a step of the other format waits until the
  // array has emptied, exactly as long as the old format's latency.
  task automatic run_vectors(string name, int steps);
    string path;
    string command;
    string tag;
    int seed;
    int fd;
    int code;
    int next_entry;
    int last_entry;
    bit last_fp16;
    bit any_step;
    logic [31:0] word;
    logic [LANES*LANES-1:0] selects;
    bit vector_shadow_sparse;
    bit vector_sparse_set;
    seed = int'($urandom_range(1000000, 1));
    path = $sformatf("%s/%s_%0d.txt", vector_dir, name, seed);
    command = $sformatf(
        "python3 dv/mac/fp_vectors.py --test %s --seed %0d --steps %0d --out %s",
        name,
        seed,
        steps,
        path
    );
    $display("running %s", command);
    code = $system(command);
    if (code != 0) begin
      $display("TEST FAILED: the vector generator exited with %0d", code);
      $finish;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s", path);
      $finish;
    end
    next_entry = cycle;
    last_entry = cycle;
    last_fp16 = 1'b0;
    any_step = 1'b0;
    vector_shadow_sparse = 1'b0;
    vector_sparse_set = 1'b0;
    forever begin
      code = $fscanf(fd, " %s", tag);
      if (code != 1) begin
        errors++;
        $display("%s ends without its end record", path);
        break;
      end
      if (tag == "E") break;
      if (tag == "W" || tag == "A") begin
        int group;
        group = 0;
        if (tag == "W") code = $fscanf(fd, " %h", group);
        code = $fscanf(fd, " %h", selects);
        quiet_inputs();
        wset_valid = 1'b1;
        wset_all   = tag == "A";
        wset_group = 4'(group);
        wset_sel   = wsel_t'(selects);
        if (tag == "A") vector_shadow_sparse = selects != '0;
        else vector_shadow_sparse |= selects != '0;
        for (int o = 0; o < lanes_n; o++) begin
          for (int i = 0; i < lanes_n; i++) begin
            code = $fscanf(fd, " %h", word);
            wset_data[o][i] = word;
          end
        end
        next_cycle();
      end else if (tag == "S") begin
        int fp16;
        int swap;
        int idle;
        int depthwise;
        int earliest;
        vin_t data;
        vpair_t pair;
        expect_t entry;
        code = $fscanf(fd, " %d %d %d %d", fp16, swap, idle, depthwise);
        for (int g = 0; g < groups_n; g++) begin
          for (int i = 0; i < lanes_n; i++) begin
            code = $fscanf(fd, " %h", word);
            data[g][i] = word;
          end
        end
        for (int g = 0; g < groups_n; g++) begin
          for (int i = 0; i < lanes_n; i++) begin
            code = $fscanf(fd, " %h", word);
            pair[g][i] = word[ELEM_W-1:0];
          end
        end
        for (int g = 0; g < groups_n; g++) begin
          for (int o = 0; o < lanes_n; o++) begin
            code = $fscanf(fd, " %h", word);
            entry.data[g][o] = word;
          end
        end
        if (code != 1) begin
          errors++;
          $display("%s: short step record", path);
          break;
        end

        // Wait for the step spacing and, at a change of format, for the array to empty
        earliest = next_entry;
        if (any_step && (fp16 != 0) != last_fp16) begin
          earliest = last_entry + (last_fp16 ? MAC_LAT_FP : MAC_LAT);
          if (earliest < next_entry) earliest = next_entry;
        end
        while (cycle < earliest) begin
          quiet_inputs();
          next_cycle();
        end

        quiet_inputs();
        v_valid = 1'b1;
        v_step = random_step();
        v_step.fp16 = fp16 != 0;
        v_step.swap = swap != 0;
        v_step.idle = idle != 0;
        if (depthwise != 0) v_step.mode = MODE_DW;
        else if (v_step.mode == MODE_DW) v_step.mode = MODE_WINO2;
        v_data = data;
        v_pair = pair;
        if (swap != 0) begin
          vector_sparse_set = vector_shadow_sparse;
        end
        if (idle == 0 && fp16 == 0 && vector_sparse_set) sparse_steps++;
        entry.due  = cycle + (fp16 != 0 ? MAC_LAT_FP : MAC_LAT);
        entry.step = v_step;
        expected.push_back(entry);
        if (swap != 0) swap_due.push_back(cycle + 1);
        if (idle == 0) begin
          for (int k = 1; k <= (fp16 != 0 ? FP_STEP_CYCLES : 1); k++) busy_due.push_back(cycle + k);
        end
        last_step  = v_step;
        last_data  = v_data;
        last_pair  = v_pair;
        last_entry = cycle;
        last_fp16  = fp16 != 0;
        any_step   = 1'b1;
        next_entry = cycle + (fp16 != 0 ? FP_STEP_CYCLES : 1);
        if ($urandom_range(99, 0) < extra_gap_pct) next_entry += $urandom_range(3, 1);
        next_cycle();
      end else if (tag == "C") begin
        // Clear once the array is empty
        drain();
        if (!idle) begin
          errors++;
          $display("cycle %0d: not idle after draining", cycle);
        end
        quiet_inputs();
        clear = 1'b1;
        next_cycle();
        next_entry = cycle;
      end else if (tag == "R") begin
        // Reset with the last steps still in the array
        $display("cycle %0d: reset in mid-traffic", cycle);
        apply_reset();
        any_step   = 1'b0;
        next_entry = cycle;
      end else begin
        errors++;
        $display("%s: unknown record %s", path, tag);
        break;
      end
    end
    $fclose(fd);
    drain();
    if (errors == 0) void'($system({"rm -f ", path}));
  endtask

  initial begin
    string test;
    int steps;
    int layers;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("steps=%d", steps)) steps = 3000;
    if (!$value$plusargs("layers=%d", layers)) layers = 12;
    if (!$value$plusargs("gap_step=%s", gap_step)) gap_step = "quiet";
    if (!$value$plusargs("vector_dir=%s", vector_dir)) vector_dir = "build/mac";
    if (!$value$plusargs("extra_gap=%d", extra_gap_pct)) extra_gap_pct = 30;
    if (!$value$plusargs("sparse_pct=%d", sparse_pct)) sparse_pct = 0;
    if (gap_step != "quiet" && gap_step != "held" && gap_step != "random") begin
      $display("TEST FAILED: unknown gap_step %s", gap_step);
      $finish;
    end
    last_step = '0;
    last_data = '0;
    last_pair = '0;
    lanes_n = LANES;
    groups_n = GROUPS;
    kernel_n = 3;
    wino_n = 4;
    wino_out_n = 2;
    cycle = 0;
    errors = 0;
    checked = 0;
    swaps_seen = 0;
    sparse_steps = 0;
    busy_cycles = 0;
    busy_expected = 0;
    quiet_inputs();
    apply_reset();
    $display("test %s started, step lines between steps %s, sparse sets %0d%%", test, gap_step,
             sparse_pct);
    if (test == "random") begin
      run_random(steps);
    end else if (test == "accumulate") begin
      run_accumulate(layers);
    end else if (test == "fp_random" || test == "fp_directed" || test == "mixed" ||
                 test == "sparse") begin
      run_vectors(test, steps);
    end else begin
      $display("TEST FAILED: unknown test %s", test);
      $finish;
    end
    drain();
    if (expected.size() != 0) begin
      errors++;
      $display("%0d steps never came out", expected.size());
    end
    // Check that o_busy marked every cycle of every working step, as the busy counter needs
    if (busy_cycles != busy_expected || busy_due.size() != 0) begin
      errors++;
      $display("o_busy high for %0d cycles, %0d expected", busy_cycles, busy_expected);
    end
    if (checked == 0 || swaps_seen == 0) begin
      errors++;
      $display("nothing was checked");
    end
    if (sparse_pct > 0 && sparse_steps == 0) begin
      errors++;
      $display("no step met a set with selects");
    end
    $display("checked %0d results, %0d swaps, %0d steps with selects, busy %0d cycles", checked,
             swaps_seen, sparse_steps, busy_cycles);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
