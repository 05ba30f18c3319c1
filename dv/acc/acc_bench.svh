// Accumulator bench drivers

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
logic clear = 1'b0;
logic idle;

int errors = 0;
longint cycle = 0;
int stall_pct;
int gap_pct;
int beats_seen = 0;
int drained_seen = 0;
int resets_done = 0;
bit traffic_on = 1'b0;
logic [1:0] buf_free;

// Traffic queues
step_entry_t step_q[$];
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
    $display("TEST FAILED: watchdog after %0d cycles (%0d beats checked, %0d expected beats left)",
             WATCHDOG_CYCLES, beats_seen, expect_q.size());
    $finish;
  end
end

function automatic logic [$bits(step_t)-1:0] random_step_bits();
  logic [$bits(step_t)-1:0] raw;
  for (int i = 0; i < $bits(step_t); i += 32) begin
    raw[i+:32] = $urandom;
  end
  return raw;
endfunction

// Random field values for the parts of a job that the accumulator only echoes
function automatic job_t random_job(logic buffer, mode_e mode, logic fp16, logic stride2,
                                    int tiles);
  job_t j;
  logic [$bits(job_t)-1:0] raw;
  for (int i = 0; i < $bits(job_t); i += 32) begin
    raw[i+:32] = $urandom;
  end
  j = job_t'(raw);
  j.buffer = buffer;
  j.mode = mode;
  j.fp16 = fp16;
  j.stride2 = stride2;
  j.sparse = 1'b0;
  j.tiles = 7'(tiles);
  return j;
endfunction

// Present steps in order when the bench's spacing rule lets them in
// The including bench supplies step_may_enter, step_entered, idle_step and
// check_beat, and declares expect_q before this file.
initial begin
  p_valid = 1'b0;
  p_step  = '0;
  p_data  = '0;
  forever begin
    @(posedge clk);
    if (traffic_on && step_q.size() > 0 && step_may_enter(step_q[0].step)) begin
      p_valid <= 1'b1;
      p_step  <= step_q[0].step;
      p_data  <= step_q[0].data;
      step_entered(step_q[0].step);
      void'(step_q.pop_front());
    end else begin
      p_valid <= 1'b0;
      p_step  <= idle_step();
    end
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

// Stall the drain at random, check its beats and the drained pulses
always @(posedge clk) begin
  if (rst_n) begin
    drain_ready <= $urandom_range(99) >= stall_pct;
    if (drain_valid && drain_ready) begin
      beats_seen++;
      check_beat();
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

// Hold reset, then start the traffic in the cycle that reset ends
task automatic start_traffic();
  rst_n = 1'b0;
  buf_free = 2'b11;
  repeat (4) @(posedge clk);
  traffic_on = 1'b1;
  @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);
endtask

// Assert reset in mid-traffic and drop the queued traffic
task automatic reset_begin();
  rst_n <= 1'b0;
  traffic_on = 1'b0;
  repeat (3) @(posedge clk);
  step_q = {};
  job_q = {};
  expect_drained_q = {};
  buf_free = 2'b11;
endtask

// Release reset with a step offered in the first cycle after it
task automatic reset_end();
  traffic_on = 1'b1;
  @(posedge clk);
  rst_n <= 1'b1;
  resets_done++;
endtask

// Check that the unit is idle after the last drain and that a planned reset happened
task automatic check_end();
  repeat (10) @(posedge clk);
  if (!idle) begin
    $display("TEST FAILED: not idle at the end");
    errors++;
  end
  if ($test$plusargs("reset_at") && resets_done == 0) begin
    $display("TEST FAILED: the run ended before its reset");
    errors++;
  end
endtask
