// Accumulator FP16 testbench

module tb_pnp_acc_fp;
  import pnp_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned WORDS = GROUPS * LANES;

  // Cycles from the last step of one format to the first of the other at the
  // accumulator. After the last FP16 step the sequencer waits out the array
  // and releases the INT8 step two cycles later, and the input transform
  // takes at least seven cycles to pass it to the array; +fp_to_int_gap sets
  // a tighter spacing.
  localparam int unsigned FP_TO_INT_GAP = 9 + MAC_LAT;
  localparam int unsigned INT_TO_FP_GAP = MAC_LAT_FP + 1;

  typedef struct {
    int acc;
    logic fp;
    logic [12:0] x;
    logic [10:0] y;
    logic quad;
    logic first;
    logic last;
    acc_t [DRAIN_PX-1:0][LANES-1:0] data;
  } beat_t;

  typedef struct {
    logic buffer;
    mode_e mode;
    logic fp16;
    logic stride2;
    int tiles;
    int first_step;
    int steps;
  } accum_t;

  int fp_to_int_gap;
  bit check_rate;
  string vectors;
  string vector_dir;
  string vector_base;
  int nan_beats = 0;
  int fp_jobs_timed = 0;
  int fp_job_beats = 0;
  longint fp_job_cycles = 0;
  int int_jobs_timed = 0;
  int int_job_beats = 0;
  longint int_job_cycles = 0;
  longint job_first_cycle = 0;
  int job_beats = 0;
  int started = 0;
  longint last_cycle = 0;
  logic last_fp16 = 1'b0;
  bit have_last = 1'b0;

  // Vectors from the reference
  accum_t accums[$];
  beat_t expect_q[$];
  job_t acc_job[int];

  `include "acc_bench.svh"

step_entry_t steps_all[$];

  // Read the steps and accumulations
  task automatic read_stim(string path);
    int fd;
    string kind;
    int code;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s", path);
      errors++;
      $finish;
      return;
    end
    forever begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1) begin
        $display("TEST FAILED: %s ends without its end mark", path);
        errors++;
        $finish;
        return;
      end
      if (kind == "E") break;
      if (kind == "A") begin
        accum_t a;
        int buffer;
        int mode;
        int fp16;
        int stride2;
        code = $fscanf(fd, "%d %d %d %d %d", buffer, mode, fp16, a.tiles, stride2);
        if (code != 5) begin
          $display("TEST FAILED: bad accumulation line in %s", path);
          errors++;
          $finish;
          return;
        end
        a.buffer = 1'(buffer);
        a.mode = mode_e'(mode);
        a.fp16 = 1'(fp16);
        a.stride2 = 1'(stride2);
        a.first_step = steps_all.size();
        a.steps = 0;
        accums.push_back(a);
      end else if (kind == "S") begin
        step_entry_t e;
        int idle_flag;
        int fp16;
        int buffer;
        int row;
        int add;
        int last;
        int ox;
        int oy;
        code =
            $fscanf(fd, "%d %d %d %d %d %d %d %d", idle_flag, fp16, buffer, row, add, last, ox, oy);
        if (code != 8 || accums.size() == 0) begin
          $display("TEST FAILED: bad step line in %s", path);
          $finish;
          return;
        end
        e.step = step_t'(random_step_bits());
        e.step.idle = 1'(idle_flag);
        e.step.fp16 = 1'(fp16);
        e.step.buffer = 1'(buffer);
        e.step.row = 6'(row);
        e.step.add = 1'(add);
        e.step.acc_last = 1'(last);
        e.step.ox = 13'(ox);
        e.step.oy = 11'(oy);
        for (int w = 0; w < WORDS; w++) begin
          logic [31:0] word;
          code = $fscanf(fd, "%h", word);
          e.data[w/LANES][w%LANES] = word;
        end
        steps_all.push_back(e);
        accums[accums.size()-1].steps++;
      end else begin
        $display("TEST FAILED: unknown line kind %s in %s", kind, path);
        errors++;
        $finish;
        return;
      end
    end
    $fclose(fd);
  endtask

  // Read the expected drain beats
  task automatic read_beats(string path);
    int fd;
    string kind;
    int code;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s", path);
      errors++;
      $finish;
      return;
    end
    forever begin
      beat_t b;
      int fp;
      int x;
      int y;
      int quad;
      int first;
      int last;
      code = $fscanf(fd, "%s", kind);
      if (code != 1 || kind != "B" && kind != "E") begin
        $display("TEST FAILED: bad beat line in %s", path);
        errors++;
        $finish;
        return;
      end
      if (kind == "E") break;
      code = $fscanf(fd, "%d %d %d %d %d %d %d", b.acc, fp, x, y, quad, first, last);
      b.fp = 1'(fp);
      b.x = 13'(x);
      b.y = 11'(y);
      b.quad = 1'(quad);
      b.first = 1'(first);
      b.last = 1'(last);
      for (int w = 0; w < DRAIN_PX * LANES; w++) begin
        logic [ACC_W-1:0] word;
        code = $fscanf(fd, "%h", word);
        b.data[w/LANES][w%LANES] = word;
      end
      expect_q.push_back(b);
    end
    $fclose(fd);
  endtask

  function automatic bit fp32_nan(logic [31:0] value);
    return value[30:23] == 8'hFF && value[22:0] != '0;
  endfunction

  // Present steps in order: FP16 steps at most one per FP_STEP_CYCLES, and a
  // format change only after the array has emptied
  function automatic bit step_may_enter(step_t s);
    longint spacing;
    spacing = 1;
    if (have_last) begin
      if (last_fp16 != s.fp16) begin
        spacing = last_fp16 ? fp_to_int_gap : INT_TO_FP_GAP;
      end else if (last_fp16) begin
        spacing = FP_STEP_CYCLES;
      end
    end
    return cycle - last_cycle >= spacing && $urandom_range(99) >= gap_pct;
  endfunction

  function automatic void step_entered(step_t s);
    last_fp16  = s.fp16;
    last_cycle = cycle;
    have_last  = 1'b1;
  endfunction

  function automatic step_t idle_step();
    return step_t'(random_step_bits());
  endfunction

  // Check a drain beat against the reference
  task automatic check_beat();
    beat_t e;
    bit bad;
    if (expect_q.size() == 0) begin
      $display("TEST FAILED: unexpected beat at cycle %0d", cycle);
      errors++;
    end else begin
      e = expect_q.pop_front();
      bad = drain.x !== e.x || drain.y !== e.y || drain.quad !== e.quad ||
          drain.first !== e.first || drain.last !== e.last || drain.job !== acc_job[e.acc];
      for (int p = 0; p < DRAIN_PX; p++) begin
        for (int l = 0; l < LANES; l++) begin
          if (e.fp && p == 0 && fp32_nan(e.data[p][l][31:0])) begin
            nan_beats++;
            if (!fp32_nan(drain.data[p][l][31:0]) || drain.data[p][l][ACC_W-1:32] !== '0) begin
              bad = 1'b1;
            end
          end else if (drain.data[p][l] !== e.data[p][l]) begin
            bad = 1'b1;
          end
        end
      end
      if (bad) begin
        errors++;
        if (errors < 10) begin
          $display(
              "mismatch at cycle %0d, accumulation %0d: x %0d/%0d y %0d/%0d quad %0b/%0b first %0b/%0b last %0b/%0b job %0b",
              cycle, e.acc, drain.x, e.x, drain.y, e.y, drain.quad, e.quad, drain.first, e.first,
              drain.last, e.last, drain.job === acc_job[e.acc]);
          for (int l = 0; l < LANES; l++) begin
            $display("  lane %0d pixel 0: got %09h expected %09h", l, drain.data[0][l],
                     e.data[0][l]);
          end
        end
      end

      // Time the drain of each job from its first to its last beat
      if (e.first) begin
        job_first_cycle = cycle;
        job_beats = 0;
      end
      job_beats++;
      if (e.last && e.fp) begin
        fp_jobs_timed++;
        fp_job_beats += job_beats;
        fp_job_cycles += cycle - job_first_cycle + 1;
      end else if (e.last) begin
        int_jobs_timed++;
        int_job_beats += job_beats;
        int_job_cycles += cycle - job_first_cycle + 1;
      end
      if (e.last && check_rate && cycle - job_first_cycle + 1 != longint'(job_beats)) begin
        $display("TEST FAILED: accumulation %0d drained %0d beats in %0d cycles", e.acc, job_beats,
                 cycle - job_first_cycle + 1);
        errors++;
      end
    end
  endtask

  // Reset in mid-traffic: drop every accumulation already started and go on
  // with the next. Each accumulation writes its rows before adding, so later
  // ones keep their expected beats.
  initial begin
    int reset_at;
    if ($value$plusargs("reset_at=%d", reset_at)) begin
      beat_t kept[$];
      while (cycle < reset_at) @(posedge clk);
      $display("reset at cycle %0d: %0d accumulations started, %0d beats checked", cycle, started,
               beats_seen);
      reset_begin();
      foreach (expect_q[i]) begin
        if (expect_q[i].acc >= started) kept.push_back(expect_q[i]);
      end
      $display("dropping %0d expected beats of the started accumulations",
               expect_q.size() - kept.size());
      expect_q = kept;
      reset_end();
    end
  end

  // Reset, then every accumulation of the vector set
  initial begin
    if (!$value$plusargs("vectors=%s", vectors)) begin
      $display("TEST FAILED: no +vectors given");
      $finish;
    end
    if (!$value$plusargs("vector_dir=%s", vector_dir)) vector_dir = "build/acc";
    if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 30;
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 10;
    if (!$value$plusargs("fp_to_int_gap=%d", fp_to_int_gap)) fp_to_int_gap = FP_TO_INT_GAP;
    check_rate = $test$plusargs("check_rate");
    // Let the reference write this run's vectors under a name of its own
    begin
      string tag;
      string command;
      int status;
      int data_seed;
      tag = $sformatf("%08x", $urandom);
      vector_base = {vector_dir, "/", vectors, ".", tag};
      command =
          $sformatf("python3 dv/acc/acc_ref.py --out %s --tag %s %s", vector_dir, tag, vectors);
      if ($value$plusargs("data_seed=%d", data_seed)) begin
        command = $sformatf("%s --seed %0d", command, data_seed);
      end
      $display("running the reference: %s", command);
      status = $system(command);
      if (status != 0) begin
        $display("TEST FAILED: the reference stopped with status %0d", status);
        errors++;
        $finish;
      end
    end
    if (errors == 0) read_stim({vector_base, ".stim"});
    if (errors == 0) read_beats({vector_base, ".beats"});
    $display(
        "accumulator FP16 test %s: %0d accumulations, %0d steps, %0d beats, stall %0d%%, gaps %0d%%, FP16 to INT8 spacing %0d",
        vectors, accums.size(), steps_all.size(), expect_q.size(), stall_pct, gap_pct,
        fp_to_int_gap);
    start_traffic();

    for (int n = 0; n < accums.size(); n++) begin
      accum_t a;
      a = accums[n];

      // Wait for the buffer's previous drain; a reset frees both
      while (!buf_free[a.buffer]) @(posedge clk);
      buf_free[a.buffer] = 1'b0;
      started = n + 1;
      acc_job[n] = random_job(a.buffer, a.mode, a.fp16, a.stride2, a.tiles);
      job_q.push_back(acc_job[n]);
      for (int s = 0; s < a.steps; s++) begin
        step_q.push_back(steps_all[a.first_step+s]);
      end
      expect_drained_q.push_back(a.buffer);
      if (n % 4 == 3) begin
        $display("sent %0d accumulations, %0d beats checked", n + 1, beats_seen);
      end
    end

    // Wait for the last drain
    if ($test$plusargs("reset_at")) begin
      while (resets_done == 0) @(posedge clk);
    end
    while (expect_q.size() > 0 || expect_drained_q.size() > 0) @(posedge clk);
    check_end();
    $display("%0d beats checked (%0d NaN lanes), %0d drains, %0d errors", beats_seen, nan_beats,
             drained_seen, errors);
    if (fp_jobs_timed > 0) begin
      $display("FP16 drain: %0d beats in %0d cycles over %0d jobs", fp_job_beats, fp_job_cycles,
               fp_jobs_timed);
    end
    if (int_jobs_timed > 0) begin
      $display("INT8 drain: %0d beats in %0d cycles over %0d jobs", int_job_beats, int_job_cycles,
               int_jobs_timed);
    end
    if (errors == 0) begin
      void'($system({"rm -f ", vector_base, ".stim ", vector_base, ".beats"}));
      $display("TEST PASSED");
    end else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
