// DMA test cases

localparam longint unsigned MEM_BASE = 64'h12_3456_0000;
localparam longint unsigned MEM_STRIDE = 64'h4_0000;

int spad_cursor;
int spad_src_cursor;
int mem_slot;
int task_count;

// Fill a byte range of memory with random data
task automatic fill_mem(longint unsigned lo, longint unsigned bytes);
  for (longint unsigned a = lo; a < lo + bytes; a++) u_mem.write_byte(a, 8'($urandom));
endtask

function automatic int unsigned round16(int unsigned value);
  return (value + 15) & ~32'd15;
endfunction

// Next memory region of its own
function automatic longint unsigned next_mem();
  mem_slot++;
  return MEM_BASE + mem_slot * MEM_STRIDE;
endfunction

// Place a region of the given size in the destination half of the scratchpad
function automatic spad_addr_t next_spad(int unsigned words);
  spad_addr_t base;
  if (spad_cursor + words + 8 > SPAD_WORDS / 2) spad_cursor = 0;
  base = spad_addr_t'(spad_cursor + $urandom_range(7));
  spad_cursor = base + words + 1;
  return base;
endfunction

// Random activation box; the source tensor is written here as well
task automatic make_box(output dma_task_t t, input task_kind_e kind, input bit fp16,
                        input bit spad_ext, input bit big);
  int pixel_bytes;
  int row_words;
  longint unsigned base;
  t = '0;
  t.kind = kind;
  t.fp16 = fp16;
  t.spad_ext = spad_ext;
  t.desc_idx = idx_t'(task_count);
  t.slot = slot_e'(task_count % SLOTS);
  t.desc_last = ($urandom_range(1) == 1);
  task_count++;
  pixel_bytes = fp16 ? 16 : 8;
  t.img_w = big ? 16'($urandom_range(40, 90)) : 16'($urandom_range(1, 24));
  t.img_h = 16'($urandom_range(1, 8));
  t.cols = big ? 16'($urandom_range(30, 90)) : 16'($urandom_range(1, 30));
  t.rows = 16'($urandom_range(1, 6));
  t.planes = 11'($urandom_range(1, 3));
  if (kind == TASK_STORE) begin
    t.x0 = 17'($urandom_range(0, 6));
    t.y0 = 17'($urandom_range(0, 4));
    t.img_w = t.x0 + t.cols;
    t.img_h = t.y0 + t.rows;
  end else begin
    t.x0 = 17'($urandom_range(0, t.img_w + 4)) - 17'sd3;
    t.y0 = 17'($urandom_range(0, t.img_h + 4)) - 17'sd3;
  end
  if (spad_ext && kind == TASK_STORE) t.x0 = t.x0 & ~17'd1;
  if (spad_ext) begin
    t.ext_row_pitch = round16(t.img_w * pixel_bytes) + 16 * $urandom_range(0, 2);
    t.ext_plane_pitch = t.img_h * t.ext_row_pitch + 16 * $urandom_range(0, 3);
    base = spad_src_cursor * 16;
    spad_src_cursor += (t.planes * t.ext_plane_pitch) / 16 + 4;
    if (spad_src_cursor > SPAD_WORDS - 4096) spad_src_cursor = SPAD_WORDS / 2;
    t.ext_addr = addr_t'(base);
    for (int w = 0; w < (t.planes * t.ext_plane_pitch) / 16; w++) begin
      spad[(base/16+w)%SPAD_WORDS] = {$urandom, $urandom, $urandom, $urandom};
    end
  end else begin
    t.ext_row_pitch = t.img_w * pixel_bytes + $urandom_range(0, 40);
    t.ext_plane_pitch = t.img_h * t.ext_row_pitch + $urandom_range(0, 70);
    base = next_mem() + $urandom_range(0, 4095);
    t.ext_addr = addr_t'(base);
    if (kind != TASK_STORE) fill_mem(base, t.planes * t.ext_plane_pitch);
  end
  row_words = fp16 ? t.cols : (t.cols + 1) / 2;
  t.sp.row_pitch = 16'(row_words + $urandom_range(0, 3));
  t.sp.plane_pitch = 16'(t.rows * t.sp.row_pitch + $urandom_range(0, 5));
  t.sp.base = next_spad(t.planes * t.sp.plane_pitch);
  t.pad_value = 16'($urandom);
  if (kind == TASK_STORE) begin
    for (int w = 0; w < t.planes * t.sp.plane_pitch; w++) begin
      spad[(t.sp.base+w)%SPAD_WORDS] = {$urandom, $urandom, $urandom, $urandom};
    end
  end
endtask

task automatic make_linear(output dma_task_t t, input task_kind_e kind);
  longint unsigned base;
  t = '0;
  t.kind = kind;
  t.desc_idx = idx_t'(task_count);
  t.slot = kind == TASK_LOAD_WGT ? slot_e'(SLOT_WGT0 + task_count % 2) :
        slot_e'(SLOT_PAR0 + task_count % 2);
  task_count++;
  t.lin_words = 14'($urandom_range(1, 40));
  t.lin_dst = 13'($urandom);
  base = next_mem() + $urandom_range(0, 4095);
  t.ext_addr = addr_t'(base);
  fill_mem(base, t.lin_words * 32);
endtask

// Queue a task and its expected result
task automatic issue(dma_task_t t);
  case (t.kind)
    TASK_LOAD_ACT: begin
      model_load(t);
      load_q.push_back(t);
    end
    TASK_LOAD_WGT, TASK_LOAD_PAR: begin
      model_linear(t);
      load_q.push_back(t);
    end
    default: begin
      model_store(t);
      store_q.push_back(t);
    end
  endcase
endtask

// Wait for every expected completion, then for the engine to go idle
task automatic wait_done(string what);
  int limit;
  limit = 0;
  while ((load_done_q.size() < exp_load_slots.size() ||
            store_done_q.size() < exp_store_idx.size() || !idle ||
            load_q.size() != 0 || store_q.size() != 0) && limit < 2_000_000) begin
    @(posedge clk);
    limit++;
  end
  if (limit >= 2_000_000) begin
    $display("TEST FAILED: %s did not complete", what);
    $finish;
  end
  repeat (4) @(posedge clk);
  foreach (exp_load_slots[i]) begin
    if (i >= load_done_q.size() || load_done_q[i] != exp_load_slots[i]) begin
      $display("ERROR %s: load completion %0d is slot %0d, expected %0d", what, i,
               (i < load_done_q.size()) ? int'(load_done_q[i]) : -1, exp_load_slots[i]);
      errors++;
    end
  end
  foreach (exp_store_idx[i]) begin
    if (i >= store_done_q.size() || store_done_q[i] != exp_store_idx[i]) begin
      $display("ERROR %s: store completion %0d out of order", what, i);
      errors++;
    end
    if (i >= read_done_q.size() || read_done_q[i] != exp_read_slots[i]) begin
      $display("ERROR %s: store read completion %0d missing or out of order", what, i);
      errors++;
    end
  end
  if (load_done_q.size() != exp_load_slots.size() ||
        store_done_q.size() != exp_store_idx.size()) begin
    $display("ERROR %s: %0d load and %0d store completions, expected %0d and %0d", what,
             load_done_q.size(), store_done_q.size(), exp_load_slots.size(), exp_store_idx.size());
    errors++;
  end
  load_done_q.delete();
  store_done_q.delete();
  store_done_last_q.delete();
  read_done_q.delete();
endtask

// One batch of random work, checked against the model
task automatic run_batch(string what, int loads, int linears, int stores, bit spad_ext);
  dma_task_t t;
  model_clear();
  for (int i = 0; i < loads; i++) begin
    make_box(t, TASK_LOAD_ACT, $urandom_range(1), spad_ext && $urandom_range(1), $urandom_range(3
             ) == 0);
    issue(t);
  end
  for (int i = 0; i < linears; i++) begin
    make_linear(t, $urandom_range(1) ? TASK_LOAD_WGT : TASK_LOAD_PAR);
    issue(t);
  end
  for (int i = 0; i < stores; i++) begin
    make_box(t, TASK_STORE, $urandom_range(1), spad_ext && $urandom_range(1), $urandom_range(3
             ) == 0);
    issue(t);
  end
  wait_done(what);
  model_check(what);
endtask

// Wide boxes inside the image, so that every row needs bursts
task automatic run_wide_batch(string what, int loads);
  dma_task_t t;
  model_clear();
  for (int i = 0; i < loads; i++) begin
    make_box(t, TASK_LOAD_ACT, $urandom_range(1), 1'b0, 1'b1);
    t.x0 = 0;
    t.y0 = 0;
    t.img_w = t.cols;
    t.img_h = t.rows;
    issue(t);
  end
  make_linear(t, TASK_LOAD_WGT);
  issue(t);
  wait_done(what);
  model_check(what);
endtask

task automatic memory_setup(int rd_lat, int wr_lat, int ready_pct, bit reorder, bit interleave);
  u_mem.configure(rd_lat, wr_lat, ready_pct, reorder, interleave, int'($urandom));
endtask

// Reset in mid-traffic; with early set, a load waits to start in the first cycle after it
task automatic do_reset(int cycles, bit early);
  dma_task_t t;
  rst_n = 1'b0;
  load_q.delete();
  store_q.delete();
  fetch_q.delete();
  fetch_idx_q.delete();
  err_order_q.delete();
  repeat (cycles) @(posedge clk);
  if (early) begin
    model_clear();
    make_box(t, TASK_LOAD_ACT, 1'b0, 1'b0, 1'b0);
    issue(t);
  end
  @(negedge clk);
  rst_n = 1'b1;
  load_done_q.delete();
  store_done_q.delete();
  store_done_last_q.delete();
  read_done_q.delete();
  err_code_q.delete();
  err_idx_q.delete();
  err_addr_q.delete();
  if (early) begin
    wait_done("first cycle after reset");
    model_check("first cycle after reset");
  end
endtask

// Descriptor fetches: four beats of the ring entry, in order
task automatic run_fetches(int count);
  longint unsigned base;
  logic [AXI_DW-1:0] expected;
  base = next_mem();
  fill_mem(base, count * DESC_BYTES);
  fetch_beats_q.delete();
  fetch_last_count = 0;
  for (int i = 0; i < count; i++) begin
    fetch_q.push_back(addr_t'(base + i * DESC_BYTES));
    fetch_idx_q.push_back(idx_t'(i));
  end
  while (fetch_last_count < count || fetch_q.size() != 0) @(posedge clk);
  repeat (4) @(posedge clk);
  if (fetch_beats_q.size() != count * DESC_BEATS) begin
    $display("ERROR fetch: %0d beats, expected %0d", fetch_beats_q.size(), count * DESC_BEATS);
    errors++;
  end
  foreach (fetch_beats_q[i]) begin
    for (int b = 0; b < 32; b++) expected[b*8+:8] = u_mem.read_byte(base + i * 32 + b);
    if (fetch_beats_q[i] !== expected) begin
      $display("ERROR fetch: beat %0d differs", i);
      errors++;
    end
  end
  $display("check fetch: %0d descriptors", count);
endtask

// Injected errors: code, index and the AxADDR of an issued burst over the range. A beat
// shared by two rows is read twice, so every report is checked.
task automatic check_error(string what, err_code_e code, idx_t idx, longint unsigned lo,
                           longint unsigned hi, bit is_write);
  bit found;
  if (err_code_q.size() == 0) begin
    $display("ERROR %s: no error reported", what);
    errors++;
    return;
  end
  foreach (err_code_q[e]) begin
    if (err_code_q[e] != code || err_idx_q[e] != idx) begin
      $display("ERROR %s: error code %0d index %0d, expected %0d and %0d", what, err_code_q[e],
               err_idx_q[e], code, idx);
      errors++;
    end
    found = 1'b0;
    if (is_write) begin
      foreach (aw_addr_seen[i]) begin
        if (aw_addr_seen[i] == err_addr_q[e] && aw_addr_seen[i] < hi &&
            aw_addr_seen[i] + 32 * (aw_len_seen[i] + 1) > lo)
          found = 1'b1;
      end
    end else begin
      foreach (ar_addr_seen[i]) begin
        if (ar_addr_seen[i] == err_addr_q[e] && ar_addr_seen[i] < hi &&
            ar_addr_seen[i] + 32 * (ar_len_seen[i] + 1) > lo)
          found = 1'b1;
      end
    end
    if (!found) begin
      $display("ERROR %s: error address %h is no issued burst over %h..%h", what, err_addr_q[e],
               lo, hi);
      errors++;
    end
    $display("check %s, code %0d index %0d address %h", what, err_code_q[e], err_idx_q[e],
             err_addr_q[e]);
  end
  err_code_q.delete();
  err_idx_q.delete();
  err_addr_q.delete();
endtask

task automatic run_errors();
  dma_task_t t;
  dma_task_t s;
  longint unsigned lo;
  // Read error on a load
  model_clear();
  make_box(t, TASK_LOAD_ACT, 1'b0, 1'b0, 1'b1);
  t.x0 = 0;
  t.y0 = 0;
  t.rows = 3;
  t.img_w = t.cols;
  t.img_h = t.rows;
  lo = t.ext_addr + t.ext_row_pitch;
  u_mem.inject_range(lo, lo + 1, 1'b0, 1'b1);
  load_q.push_back(t);
  exp_load_slots.push_back(t.slot);
  wait_done("read error");
  check_error("read error", ERR_RD_DECERR, t.desc_idx, lo, lo + 1, 1'b0);
  u_mem.clear_injections();
  // Write error on a store
  model_clear();
  make_box(s, TASK_STORE, 1'b1, 1'b0, 1'b1);
  lo = s.ext_addr + s.y0 * s.ext_row_pitch + s.x0 * 16 + 40;
  u_mem.inject_range(lo, lo + 1, 1'b1, 1'b0);
  store_q.push_back(s);
  exp_store_idx.push_back(s.desc_idx);
  exp_read_slots.push_back(s.slot);
  wait_done("write error");
  check_error("write error", ERR_WR_SLVERR, s.desc_idx, lo, lo + 1, 1'b1);
  u_mem.clear_injections();
  // Fetch error
  lo = next_mem();
  u_mem.inject_range(lo, lo + 1, 1'b0, 1'b0);
  fetch_q.push_back(addr_t'(lo));
  fetch_idx_q.push_back(idx_t'(77));
  fetch_last_count = 0;
  while (fetch_last_count < 1) @(posedge clk);
  repeat (4) @(posedge clk);
  check_error("fetch error", ERR_FETCH_SLV, idx_t'(77), lo, lo + 1, 1'b0);
  u_mem.clear_injections();
  // Errors on many bursts at once: none may be lost
  model_clear();
  for (int i = 0; i < 4; i++) begin
    make_box(t, TASK_LOAD_ACT, 1'b1, 1'b0, 1'b1);
    t.x0 = 0;
    t.y0 = 0;
    t.img_w = t.cols;
    t.img_h = t.rows;
    load_q.push_back(t);
    exp_load_slots.push_back(t.slot);
  end
  u_mem.inject_count(1'b0, 1, 1'b1);
  u_mem.inject_count(1'b0, 2, 1'b0);
  u_mem.inject_count(1'b0, 3, 1'b1);
  make_box(s, TASK_STORE, 1'b0, 1'b0, 1'b0);
  store_q.push_back(s);
  exp_store_idx.push_back(s.desc_idx);
  exp_read_slots.push_back(s.slot);
  u_mem.inject_count(1'b1, 1, 1'b1);
  wait_done("error burst");
  if (err_code_q.size() != 4) begin
    $display("ERROR error burst: %0d errors reported, expected 4", err_code_q.size());
    errors++;
  end
  $display("check error burst, %0d errors reported", err_code_q.size());
  err_code_q.delete();
  err_idx_q.delete();
  err_addr_q.delete();
  u_mem.clear_injections();
endtask

// Every burst of several loads and stores fails; each is reported exactly once
task automatic run_error_storm();
  dma_task_t t;
  int ar_before;
  int aw_before;
  int expected;
  idx_t first_idx;
  model_clear();
  ar_before   = ar_addr_seen.size();
  aw_before   = aw_addr_seen.size();
  both_errors = 0;
  first_idx   = idx_t'(task_count);
  for (int i = 0; i < 8; i++) begin
    make_box(t, i % 2 ? TASK_STORE : TASK_LOAD_ACT, 1'b0, 1'b0, 1'b1);
    u_mem.inject_range(t.ext_addr & ~64'hfff, (t.ext_addr & ~64'hfff) + MEM_STRIDE, i % 2,
                       i % 4 == 0);
    if (t.kind == TASK_STORE) begin
      store_q.push_back(t);
      exp_store_idx.push_back(t.desc_idx);
      exp_read_slots.push_back(t.slot);
    end else begin
      load_q.push_back(t);
      exp_load_slots.push_back(t.slot);
    end
  end
  wait_done("error storm");
  expected = (ar_addr_seen.size() - ar_before) + (aw_addr_seen.size() - aw_before);
  $display("check error storm, %0d errors reported for %0d bursts, %0d cycles with two at once",
           err_code_q.size(), expected, both_errors);
  if (err_code_q.size() != expected) begin
    $display("ERROR error storm: errors lost or duplicated");
    errors++;
  end
  foreach (err_code_q[e]) begin
    if (err_idx_q[e] - first_idx >= 8 || (err_code_q[e] == ERR_RD_DECERR) != (((err_idx_q[e] - first_idx) % 4) == 0) ||
        (err_code_q[e] inside {ERR_WR_SLVERR, ERR_WR_DECERR}) != (((err_idx_q[e] - first_idx) % 2) == 1)) begin
      $display("ERROR error storm: code %0d index %0d", err_code_q[e], err_idx_q[e]);
      errors++;
    end
  end
  err_code_q.delete();
  err_idx_q.delete();
  err_addr_q.delete();
  u_mem.clear_injections();
endtask

// Abort with traffic in flight, then clear and run again
task automatic run_abort();
  dma_task_t t;
  int aw_count;
  int ar_count;
  int limit;
  int b_before;
  longint unsigned fetch_base;
  bit fetch_sent;
  model_clear();
  b_before = b_count;
  for (int i = 0; i < 6; i++) begin
    make_box(t, i % 2 ? TASK_STORE : TASK_LOAD_ACT, 1'b1, 1'b0, 1'b1);
    if (t.kind == TASK_STORE) store_q.push_back(t);
    else load_q.push_back(t);
  end
  // Abort once a write burst is in flight
  aw_count = aw_addr_seen.size();
  limit = 0;
  while (aw_addr_seen.size() == aw_count && limit < 20000) begin
    @(posedge clk);
    limit++;
  end
  repeat ($urandom_range(0, 10)) @(posedge clk);

  // Start a descriptor fetch and abort once its AR has gone out
  fetch_base = next_mem();
  fill_mem(fetch_base, DESC_BYTES);
  fetch_beats_q.delete();
  fetch_last_count = 0;
  ar_count = ar_addr_seen.size();
  fetch_q.push_back(addr_t'(fetch_base));
  fetch_idx_q.push_back(idx_t'(5));
  fetch_sent = 1'b0;
  limit = 0;
  while (!fetch_sent && limit < 20000) begin
    @(posedge clk);
    for (int i = ar_count; i < ar_addr_seen.size(); i++) begin
      if (ar_addr_seen[i] == addr_t'(fetch_base)) fetch_sent = 1'b1;
    end
    limit++;
  end
  if (!fetch_sent) begin
    $display("ERROR abort: the descriptor fetch was never issued");
    errors++;
  end

  $display("abort after %0d AW and %0d B handshakes", aw_addr_seen.size() - aw_count,
           b_count - b_before);
  abort = 1'b1;
  load_q.delete();
  store_q.delete();
  while (!idle || load_valid || store_valid) @(posedge clk);
  repeat (3) @(posedge clk);
  @(negedge clk);
  clear = 1'b1;
  @(negedge clk);
  clear = 1'b0;
  abort = 1'b0;
  $display("check abort: idle after abort, %0d AW and %0d B handshakes in all",
           aw_addr_seen.size() - aw_count, b_count - b_before);
  if (aw_addr_seen.size() - aw_count != b_count - b_before) begin
    $display("ERROR abort: write bursts left without a response");
    errors++;
  end

  // The fetch issued before the abort still delivers all its beats
  if (fetch_last_count != 1 || fetch_beats_q.size() != DESC_BEATS) begin
    $display("ERROR abort: fetch in flight gave %0d beats and %0d last beats, expected %0d and 1",
             fetch_beats_q.size(), fetch_last_count, DESC_BEATS);
    errors++;
  end
  foreach (fetch_beats_q[i]) begin
    logic [AXI_DW-1:0] expected;
    for (int b = 0; b < 32; b++) expected[b*8+:8] = u_mem.read_byte(fetch_base + i * 32 + b);
    if (fetch_beats_q[i] !== expected) begin
      $display("ERROR abort: beat %0d of the fetch in flight differs", i);
      errors++;
    end
  end
  $display("check abort: fetch in flight delivered %0d beats", fetch_beats_q.size());
  load_done_q.delete();
  store_done_q.delete();
  read_done_q.delete();
  err_code_q.delete();
  err_idx_q.delete();
  err_addr_q.delete();
endtask

// Drop at one descriptor: older ones complete with their data, younger ones still report
task automatic run_drop();
  dma_task_t t;
  dma_task_t kept[$];
  dma_task_t dropped[$];
  model_clear();
  cons_idx  = idx_t'(task_count);
  ring_mask = '1;
  for (int i = 0; i < 6; i++) begin
    make_box(t, i % 3 == 2 ? TASK_STORE : TASK_LOAD_ACT, 1'b0, 1'b0, 1'b1);
    if (i < 3) kept.push_back(t);
    else dropped.push_back(t);
  end
  foreach (kept[i]) issue(kept[i]);
  foreach (dropped[i]) begin
    if (dropped[i].kind == TASK_STORE) begin
      store_q.push_back(dropped[i]);
      exp_store_idx.push_back(dropped[i].desc_idx);
      exp_read_slots.push_back(dropped[i].slot);
    end else begin
      load_q.push_back(dropped[i]);
      exp_load_slots.push_back(dropped[i].slot);
    end
  end
  repeat ($urandom_range(20, 200)) @(posedge clk);
  drop_idx   = dropped[0].desc_idx;
  drop_valid = 1'b1;
  wait_done("drop");
  // Only the older descriptors' data is defined
  exp_spad.delete();
  exp_spad_mask.delete();
  exp_mem.delete();
  foreach (kept[i]) begin
    if (kept[i].kind == TASK_STORE) model_store(kept[i]);
    else model_load(kept[i]);
  end
  check_kept("drop");
  @(negedge clk);
  clear = 1'b1;
  @(negedge clk);
  clear = 1'b0;
  drop_valid = 1'b0;
endtask

// Data check of the kept work only, without write counts
task automatic check_kept(string what);
  int bad;
  spad_word_t got;
  bad = 0;
  foreach (exp_spad[w]) begin
    got = spad[w];
    for (int b = 0; b < 16; b++) begin
      if (exp_spad_mask[w][b] && got[b*8+:8] !== exp_spad[w][b*8+:8]) bad++;
    end
  end
  foreach (exp_mem[a]) begin
    if (u_mem.read_byte(a) !== exp_mem[a]) bad++;
  end
  if (bad != 0) begin
    $display("ERROR %s: %0d bytes of older descriptors differ", what, bad);
    errors++;
  end
  $display("check %s: %0d scratchpad words and %0d memory bytes of older descriptors", what,
           exp_spad.num(), exp_mem.num());
endtask

// Read bandwidth on a 1 MiB box at 200-cycle latency
task automatic run_bandwidth();
  dma_task_t t;
  real ratio;
  model_clear();
  t = '0;
  t.kind = TASK_LOAD_ACT;
  t.slot = SLOT_IN0;
  t.cols = 128;
  t.rows = 64;
  t.planes = 16;
  t.img_w = 128;
  t.img_h = 64;
  t.ext_addr = addr_t'(MEM_BASE);
  t.ext_row_pitch = 1024;
  t.ext_plane_pitch = 64 * 1024;
  t.sp.base = '0;
  t.sp.row_pitch = 64;
  t.sp.plane_pitch = 4096;
  for (int p = 0; p < 16; p++) begin
    for (int k = 0; k < 16; k++) u_mem.write_byte(MEM_BASE + p * 65536 + k * 4099, 8'($urandom));
  end
  first_ar_cycle = -1;
  r_beats = 0;
  issue(t);
  wait_done("bandwidth");
  model_check("bandwidth");
  ratio = real'(r_beats) / real'(last_r_cycle - first_ar_cycle + 1);
  $display(
      "DMA read bandwidth: %0d beats in %0d cycles from the first AR to the last R beat: %0.1f%% of 32 bytes a cycle",
      r_beats, last_r_cycle - first_ar_cycle + 1, 100.0 * ratio);
  if (ratio < 0.9) begin
    $display("ERROR bandwidth: %0.1f%% is below the 90%% target", 100.0 * ratio);
    errors++;
  end
endtask

// Box of short rows as deep layers load them: 7 or 14 pixels, a row pitch
// with a gap after each row, padding or a narrower box, several planes
task automatic make_short_box(output dma_task_t t, input bit fp16, input int width,
                              input int gap_bytes, input bit pad);
  int pixel_bytes;
  int row_words;
  longint unsigned base;
  t = '0;
  t.kind = TASK_LOAD_ACT;
  t.fp16 = fp16;
  t.desc_idx = idx_t'(task_count);
  t.slot = slot_e'(task_count % SLOTS);
  task_count++;
  pixel_bytes = fp16 ? 16 : 8;
  t.img_w = 16'(width);
  t.img_h = 16'($urandom_range(3, 9));
  if (pad) begin
    t.x0 = -17'sd1 - 17'($urandom_range(0, 1));
    t.y0 = -17'sd1 - 17'($urandom_range(0, 1));
    t.cols = 16'(width + 2 + $urandom_range(0, 3));
    t.rows = 16'(t.img_h + 2 + $urandom_range(0, 2));
  end else if (width > 3) begin
    t.x0 = 17'($urandom_range(0, 2));
    t.y0 = 17'($urandom_range(0, 1));
    t.cols = 16'(width - t.x0 - $urandom_range(0, 2));
    t.rows = 16'(t.img_h - t.y0);
  end else begin
    t.x0 = '0;
    t.y0 = 17'($urandom_range(0, 1));
    t.cols = 16'(width);
    t.rows = 16'(t.img_h - t.y0);
  end
  t.planes = 11'($urandom_range(1, 6));
  t.ext_row_pitch = width * pixel_bytes + gap_bytes;
  t.ext_plane_pitch = t.img_h * t.ext_row_pitch + ($urandom_range(1) ? 0 : $urandom_range(1, 100));
  base = next_mem() + $urandom_range(0, 4095);
  t.ext_addr = addr_t'(base);
  fill_mem(base, t.planes * t.ext_plane_pitch);
  row_words = fp16 ? t.cols : (t.cols + 1) / 2;
  t.sp.row_pitch = 16'(row_words + $urandom_range(0, 3));
  t.sp.plane_pitch = 16'(t.rows * t.sp.row_pitch + $urandom_range(0, 5));
  t.sp.base = next_spad(t.planes * t.sp.plane_pitch);
  t.pad_value = 16'($urandom);
endtask

// Gap after each row: none, inside one beat, one or two whole beats, or more
function automatic int pick_gap();
  int gaps[8] = '{0, 8, 16, 40, 64, 72, 100, 136};
  return gaps[$urandom_range(7)];
endfunction

// Short-row boxes: data against the model, bursts against the burst rules
task automatic run_short(string what, int loads);
  dma_task_t t;
  int first;
  int width;
  int widths[5] = '{7, 7, 14, 1, 3};
  model_clear();
  first = ar_addr_seen.size();
  for (int i = 0; i < loads; i++) begin
    // Tiny rows share beats, and fill the 16 rows of a burst
    width = widths[$urandom_range(4)];
    make_short_box(t, $urandom_range(3) == 0, width, (width < 4) ? 8 * $urandom_range(0, 1) :
                   pick_gap(), $urandom_range(1));
    model_bursts(t);
    issue(t);
  end
  wait_done(what);
  model_check(what);
  check_bursts(what, first);
endtask

// Expected burst that holds a byte
function automatic longint unsigned burst_of(longint unsigned addr);
  foreach (exp_ar_addr[i]) begin
    if (addr >= exp_ar_addr[i] && addr < exp_ar_addr[i] + 32 * (exp_ar_len[i] + 1))
      return exp_ar_addr[i];
  end
  return '1;
endfunction

// One error in a burst that serves several rows: on a gap byte, or on a byte
// of the second row. Exactly that burst reports, against its descriptor.
task automatic run_short_error(string what, bit in_gap, bit decerr);
  dma_task_t t;
  longint unsigned lo;
  longint unsigned merged;
  int first;
  model_clear();
  first = ar_addr_seen.size();
  make_short_box(t, 1'b0, 7, in_gap ? 40 : 0, 1'b0);
  t.x0 = 0;
  t.y0 = 0;
  t.cols = 7;
  t.rows = t.img_h;
  // Keep the first two rows inside one 512-byte block
  t.ext_addr = (t.ext_addr & ~addr_t'(511)) + addr_t'($urandom_range(0, 512 - 2 * t.ext_row_pitch));
  fill_mem(t.ext_addr, t.planes * t.ext_plane_pitch);
  model_bursts(t);
  lo = t.ext_addr + (in_gap ? 56 + $urandom_range(0, 39) : t.ext_row_pitch + $urandom_range(0, 55));
  merged = burst_of(lo);
  if (merged == '1 || burst_of(t.ext_addr) != merged) begin
    $display("ERROR %s: the first two rows do not share a burst in the model", what);
    errors++;
  end
  u_mem.inject_range(lo, lo + 1, 1'b0, decerr);
  load_q.push_back(t);
  exp_load_slots.push_back(t.slot);
  wait_done(what);
  if (err_code_q.size() != 1) begin
    $display("ERROR %s: %0d errors reported, expected 1", what, err_code_q.size());
    errors++;
  end
  if (err_addr_q.size() != 0 && err_addr_q[0] != addr_t'(merged)) begin
    $display("ERROR %s: error address %h, expected the merged burst at %h", what, err_addr_q[0],
             merged);
    errors++;
  end
  check_error(what, decerr ? ERR_RD_DECERR : ERR_RD_SLVERR, t.desc_idx, lo, lo + 1, 1'b0);
  check_bursts(what, first);
  u_mem.clear_injections();
endtask

// The drop reaches the DMA a cycle after the sequencer raises it, so a burst
// of the dropped descriptor can issue in the cycle the drop arrives. That
// burst must drain like any other, and none issues after it.
task automatic run_drop_at_issue();
  dma_task_t t;
  dma_task_t kept[$];
  dma_task_t dropped[$];
  longint drop_cycle;
  int after;
  int region;
  int count;
  model_clear();
  cons_idx  = idx_t'(task_count);
  ring_mask = '1;
  for (int i = 0; i < 4; i++) begin
    make_short_box(t, 1'b0, 7, pick_gap(), 1'b1);
    if (i < 2) kept.push_back(t);
    else dropped.push_back(t);
  end
  foreach (kept[i]) issue(kept[i]);
  foreach (dropped[i]) begin
    load_q.push_back(dropped[i]);
    exp_load_slots.push_back(dropped[i].slot);
  end
  region = int'((dropped[0].ext_addr - MEM_BASE) / MEM_STRIDE);
  drop_cycle = -1;
  for (int c = 0; c < 100000 && drop_cycle < 0; c++) begin
    @(negedge clk);
    if (u_dut.u_rd.issue_axi && u_dut.u_rd.burst_idx_r == dropped[0].desc_idx) begin
      drop_idx   = dropped[0].desc_idx;
      drop_valid = 1'b1;
      drop_cycle = cycle;
      after      = ar_addr_seen.size();
    end
  end
  if (drop_cycle < 0) begin
    $display("TEST FAILED: no burst of the dropped descriptor was issued");
    $finish;
  end
  wait_done("drop at issue");
  count = 0;
  for (int i = after; i < ar_addr_seen.size(); i++) begin
    if (int'((ar_addr_seen[i] - MEM_BASE) / MEM_STRIDE) >= region) count++;
  end
  $display("check drop at issue: drop raised in cycle %0d, %0d read bursts of dropped descriptors from then on",
           drop_cycle, count);
  if (count != 1) begin
    $display("ERROR drop at issue: expected only the burst issued with the drop");
    errors++;
  end
  exp_spad.delete();
  exp_spad_mask.delete();
  exp_mem.delete();
  foreach (kept[i]) model_load(kept[i]);
  check_kept("drop at issue");
  @(negedge clk);
  clear = 1'b1;
  @(negedge clk);
  clear = 1'b0;
  drop_valid = 1'b0;
endtask

// Read bandwidth on 7-pixel INT8 rows as a deep layer loads them: a 7x7
// image of 256 channel blocks, dense in memory, one pad pixel at each side
task automatic run_short_bandwidth(int latency);
  dma_task_t t;
  int first;
  longint cycles;
  real bus;
  real useful;
  model_clear();
  t = '0;
  t.kind = TASK_LOAD_ACT;
  t.slot = SLOT_IN0;
  t.img_w = 7;
  t.img_h = 7;
  t.x0 = -17'sd1;
  t.y0 = -17'sd1;
  t.cols = 10;
  t.rows = 10;
  t.planes = 256;
  t.ext_addr = addr_t'(MEM_BASE + 32'h1234);
  t.ext_row_pitch = 56;
  t.ext_plane_pitch = 392;
  t.sp.base = '0;
  t.sp.row_pitch = 8;
  t.sp.plane_pitch = 80;
  t.pad_value = 16'h0033;
  fill_mem(t.ext_addr, 256 * 392);
  first_ar_cycle = -1;
  r_beats = 0;
  first = ar_addr_seen.size();
  model_bursts(t);
  issue(t);
  wait_done("short rows");
  model_check("short rows");
  check_bursts("short rows", first);
  cycles = last_r_cycle - first_ar_cycle + 1;
  bus = real'(r_beats) / real'(cycles);
  useful = real'(256 * 7 * 56) / (32.0 * real'(cycles));
  $display(
      "DMA short-row read, %0d-cycle latency: %0d bursts, %0d beats in %0d cycles from the first AR to the last R beat: bus %0.1f%%, image bytes %0.1f%% of 32 bytes a cycle",
      latency, ar_addr_seen.size() - first, r_beats, cycles, 100.0 * bus, 100.0 * useful);
endtask

// Box of narrow rows placed at a byte offset inside a 512-byte block, so that
// the 16-row limit of a burst falls where two rows share a beat
task automatic make_limit_box(output dma_task_t t, input bit fp16, input int width,
                              input int row_pitch, input int offset, input int img_h, input int y0,
                              input int rows, input int planes, input int plane_pitch);
  int row_words;
  longint unsigned base;
  t = '0;
  t.kind = TASK_LOAD_ACT;
  t.fp16 = fp16;
  t.desc_idx = idx_t'(task_count);
  t.slot = slot_e'(task_count % SLOTS);
  task_count++;
  t.img_w = 16'(width);
  t.img_h = 16'(img_h);
  t.x0 = '0;
  t.y0 = 17'(y0);
  t.cols = 16'(width);
  t.rows = 16'(rows);
  t.planes = 11'(planes);
  t.ext_row_pitch = row_pitch;
  t.ext_plane_pitch = plane_pitch;
  base = next_mem() + 512 * $urandom_range(0, 6) + offset;
  t.ext_addr = addr_t'(base);
  fill_mem(base, planes * plane_pitch);
  row_words = fp16 ? t.cols : (t.cols + 1) / 2;
  t.sp.row_pitch = 16'(row_words + $urandom_range(0, 3));
  t.sp.plane_pitch = 16'(t.rows * t.sp.row_pitch + $urandom_range(0, 5));
  t.sp.base = next_spad(t.planes * t.sp.plane_pitch);
  t.pad_value = 16'($urandom);
endtask

// Queue a box and fail the case if the model says it misses its corner
task automatic issue_limit_box(string what, dma_task_t t, bit held_back, bit joined_last);
  int held_before;
  int joined_before;
  held_before   = model_limit_shared;
  joined_before = model_shared_last;
  model_bursts(t);
  if (held_back && model_limit_shared == held_before) begin
    $display("ERROR %s: no row is held back by the row limit at a shared beat", what);
    errors++;
  end
  if (joined_last && model_shared_last == joined_before) begin
    $display("ERROR %s: no row joins at a shared beat as the 16th row", what);
    errors++;
  end
  issue(t);
endtask

// Check the boxes queued since first, then start the next group
task automatic check_limit_case(string what, ref int first);
  wait_done(what);
  model_check(what);
  check_bursts(what, first);
  model_clear();
  first = ar_addr_seen.size();
endtask

// Shared beats at the 16-row limit of a burst. Each box is loaded alone and
// then all of them back to back; data is checked against the model and the
// read bursts against the burst rules.
task automatic run_burst_limit(bit together);
  dma_task_t t;
  dma_task_t upper;
  dma_task_t lower;
  int first;
  string what;
  what = together ? "burst limit, back to back" : "burst limit";
  model_clear();
  first = ar_addr_seen.size();

  // Stage INT8 rows of one pixel, four to a beat, the 17th row in the 16th row's beat
  $display("%s: INT8, the 17th row starts in the 16th row's last beat", what);
  make_limit_box(t, 1'b0, 1, 8, 8, 24, 0, 24, 1, 192);
  issue_limit_box(what, t, 1'b1, 1'b0);
  if (!together) check_limit_case(what, first);

  // Stage the 16th row in the 15th row's beat, the 17th in a beat of its own
  $display("%s: INT8, the 16th row joins at a shared beat", what);
  make_limit_box(t, 1'b0, 1, 8, 0, 24, 0, 24, 1, 192);
  issue_limit_box(what, t, 1'b0, 1'b1);
  if (!together) check_limit_case(what, first);

  // Stage three planes with a pad row above each, which the limit counts
  $display("%s: INT8 planes, a pad row between the 16th and the 17th row", what);
  make_limit_box(t, 1'b0, 1, 8, 0, 7, -1, 8, 3, 56);
  issue_limit_box(what, t, 1'b1, 1'b0);
  if (!together) check_limit_case(what, first);

  // Stage FP16 rows of one pixel, two to a beat
  $display("%s: FP16, the 17th row starts in the 16th row's last beat", what);
  make_limit_box(t, 1'b1, 1, 16, 16, 20, 0, 20, 1, 320);
  issue_limit_box(what, t, 1'b1, 1'b0);
  if (!together) check_limit_case(what, first);

  // Stage the shared beat at the end of its block: the 17th row reads it again
  // in a burst of one beat, then goes on in the next block
  $display("%s: INT8, the shared beat at the limit ends its block", what);
  make_limit_box(t, 1'b0, 3, 24, 112, 20, 0, 20, 1, 480);
  issue_limit_box(what, t, 1'b1, 1'b0);
  if (!together) check_limit_case(what, first);

  // Stage the 16th row joining at a shared beat that ends its block
  $display("%s: INT8, the 16th row joins at a shared beat that ends its block", what);
  make_limit_box(t, 1'b0, 3, 24, 136, 20, 0, 20, 1, 480);
  issue_limit_box(what, t, 1'b0, 1'b1);
  if (!together) check_limit_case(what, first);

  // Split one tensor into two tasks whose boundary rows share a beat, which
  // each task reads in its own burst
  $display("%s: INT8, two tasks share a beat at their boundary", what);
  make_limit_box(upper, 1'b0, 1, 8, 8, 24, 0, 10, 1, 192);
  lower = upper;
  lower.desc_idx = idx_t'(task_count);
  lower.slot = slot_e'(task_count % SLOTS);
  task_count++;
  lower.y0 = 17'sd10;
  lower.rows = 16'd14;
  lower.sp.plane_pitch = 16'(lower.rows * lower.sp.row_pitch);
  lower.sp.base = next_spad(lower.sp.plane_pitch);
  if (((upper.ext_addr + 9 * 8 + 7) >> 5) != ((upper.ext_addr + 10 * 8) >> 5)) begin
    $display("ERROR %s: the boundary rows of the two tasks do not share a beat", what);
    errors++;
  end
  issue_limit_box(what, upper, 1'b0, 1'b0);
  issue_limit_box(what, lower, 1'b0, 1'b0);
  wait_done(what);
  model_check(what);
  check_bursts(what, first);
endtask

// Box whose planes lie 2 to 4 GiB apart and whose first row lies 4 to 64 GiB
// past the base, so that the plane and row steps and the first-row multiply
// carry past address bit 31. Task k of a batch keeps to its own 128 GiB.
task automatic make_far_box(output dma_task_t t, input task_kind_e kind, input bit fp16,
                            input int k);
  int pixel_bytes;
  int row_words;
  longint x_lo;
  longint x_hi;
  longint y;
  longint unsigned row_addr;
  t = '0;
  t.kind = kind;
  t.fp16 = fp16;
  t.desc_idx = idx_t'(task_count);
  t.slot = slot_e'(task_count % SLOTS);
  t.desc_last = ($urandom_range(1) == 1);
  task_count++;
  pixel_bytes = fp16 ? 16 : 8;
  t.cols = 16'($urandom_range(1, 40));
  t.rows = 16'($urandom_range(1, 4));
  t.planes = 11'($urandom_range(2, 3));
  t.x0 = 17'($urandom_range(0, 4000));
  t.y0 = 17'($urandom_range(1024, 4000));
  t.img_w = 16'(t.x0 + t.cols);
  t.img_h = 16'(t.y0 + t.rows);
  if (kind != TASK_STORE) begin
    // Start above or left of the image now and then, and clip the right and bottom
    if ($urandom_range(3) == 0) begin
      t.y0 = -17'sd1 - 17'($urandom_range(0, 1));
      t.img_h = 16'($urandom_range(1, 3));
    end
    if ($urandom_range(3) == 0) begin
      t.x0 = -17'sd1 - 17'($urandom_range(0, 1));
      t.img_w = 16'($urandom_range(1, 30));
    end
    if ($urandom_range(1) == 0) begin
      t.img_w = 16'(t.img_w - $urandom_range(0, 1));
      t.img_h = 16'(t.img_h - $urandom_range(0, 1));
      if (t.img_w == 0) t.img_w = 16'd1;
      if (t.img_h == 0) t.img_h = 16'd1;
    end
  end
  t.ext_row_pitch = 32'($urandom_range(1 << 24, 1 << 22));
  t.ext_plane_pitch = 32'($urandom_range(32'hFFFF_FFFF, 32'h8000_0000));
  t.ext_addr = addr_t'((longint'(k) << 37) + 64'hFFF0_0000 + $urandom_range(0, 1 << 20));

  // Write only the bytes inside the image; every other byte reads as zero
  if (kind != TASK_STORE) begin
    x_lo = (longint'(t.x0) < 0) ? 0 : longint'(t.x0);
    x_hi = (longint'(t.x0) + t.cols > t.img_w) ? longint'(t.img_w) : longint'(t.x0) + t.cols;
    for (int p = 0; p < t.planes; p++) begin
      for (int r = 0; r < t.rows; r++) begin
        y = longint'(t.y0) + r;
        if (y >= 0 && y < t.img_h && x_hi > x_lo) begin
          row_addr = t.ext_addr + longint'(p) * t.ext_plane_pitch + y * t.ext_row_pitch;
          fill_mem(row_addr + x_lo * pixel_bytes, (x_hi - x_lo) * pixel_bytes);
        end
      end
    end
  end
  row_words = fp16 ? t.cols : (t.cols + 1) / 2;
  t.sp.row_pitch = 16'(row_words + $urandom_range(0, 3));
  t.sp.plane_pitch = 16'(t.rows * t.sp.row_pitch + $urandom_range(0, 5));
  t.sp.base = next_spad(t.planes * t.sp.plane_pitch);
  t.pad_value = 16'($urandom);
  if (kind == TASK_STORE) begin
    for (int w = 0; w < t.planes * t.sp.plane_pitch; w++) begin
      spad[(t.sp.base+w)%SPAD_WORDS] = {$urandom, $urandom, $urandom, $urandom};
    end
  end
endtask

// Far boxes and a weight load across 4 GiB: data against the model, and
// the read bursts against the burst rules
task automatic run_far(string what);
  dma_task_t t;
  int first;
  model_clear();
  first = ar_addr_seen.size();
  for (int k = 0; k < 3; k++) begin
    make_far_box(t, TASK_LOAD_ACT, $urandom_range(1), k);
    model_bursts(t);
    issue(t);
  end
  make_linear(t, TASK_LOAD_WGT);
  t.lin_words = 14'($urandom_range(17, 40));
  t.ext_addr  = addr_t'((longint'(3) << 37) + 64'hFFFF_FE00 + $urandom_range(0, 511));
  fill_mem(t.ext_addr, t.lin_words * 32);
  model_bursts(t);
  issue(t);
  for (int k = 4; k < 7; k++) begin
    make_far_box(t, TASK_STORE, $urandom_range(1), k);
    issue(t);
  end
  wait_done(what);
  model_check(what);
  check_bursts(what, first);
endtask

// Test sequence
initial begin
  int batches;
  errors = 0;
  cycle = 0;
  mem_slot = 0;
  task_count = 0;
  spad_cursor = 0;
  spad_src_cursor = SPAD_WORDS / 2;
  first_ar_cycle = -1;
  abort = 1'b0;
  clear = 1'b0;
  drop_valid = 1'b0;
  drop_idx = '0;
  cons_idx = '0;
  ring_mask = '1;
  rst_n = 1'b0;
  if (!$value$plusargs("test=%s", test_name)) test_name = "load";
  if (!$value$plusargs("batches=%d", batches)) batches = 4;
  spad_gnt_pct = 70;
  for (int w = 0; w < SPAD_WORDS; w++) spad[w] = '0;
  $display("pnp_dma_tb: test %s", test_name);
  repeat (5) @(posedge clk);
  @(negedge clk);
  rst_n = 1'b1;
  case (test_name)
    "load": begin
      memory_setup(20, 4, 20, 1'b1, 1'b1);
      for (int b = 0; b < batches; b++) run_batch($sformatf("load batch %0d", b), 6, 0, 0, 0);
    end
    "linear": begin
      memory_setup(12, 4, 25, 1'b1, 1'b1);
      for (int b = 0; b < batches; b++) run_batch($sformatf("linear batch %0d", b), 0, 6, 0, 0);
    end
    "store": begin
      memory_setup(8, 30, 25, 1'b1, 1'b1);
      for (int b = 0; b < batches; b++) run_batch($sformatf("store batch %0d", b), 0, 0, 6, 0);
    end
    "spad": begin
      memory_setup(10, 10, 20, 1'b1, 1'b1);
      for (int b = 0; b < batches; b++) run_batch($sformatf("spad batch %0d", b), 4, 0, 4, 1);
    end
    "mixed": begin
      memory_setup(40, 20, 30, 1'b1, 1'b1);
      for (int b = 0; b < batches; b++) begin
        fork
          run_batch($sformatf("mixed batch %0d", b), 4, 3, 4, 1);
          run_fetches(3);
        join
      end
    end
    "stress": begin
      memory_setup(1, 1, 50, 1'b1, 1'b1);
      spad_gnt_pct = 30;
      for (int b = 0; b < batches; b++) begin
        fork
          run_batch($sformatf("stress batch %0d", b), 4, 3, 4, 1);
          run_fetches(2);
        join
      end
    end
    "fullbuf": begin
      memory_setup(60, 4, 0, 1'b1, 1'b1);
      for (int b = 0; b < batches; b++) begin
        fork
          run_wide_batch($sformatf("full buffer batch %0d", b), 6);
          begin
            // Hold every scratchpad grant until the read buffer is full
            spad_gnt_pct = 0;
            for (int c = 0; c < 5000 && rd_open != RD_SLOTS; c++) @(posedge clk);
            repeat (50) @(posedge clk);
            spad_gnt_pct = 8;
          end
        join
      end
      $display("check full buffer: at most %0d read bursts were outstanding", rd_open_max);
      if (rd_open_max != RD_SLOTS) begin
        $display("ERROR full buffer: the read buffer never filled");
        errors++;
      end
    end
    "errors": begin
      memory_setup(15, 15, 20, 1'b1, 1'b1);
      run_errors();
      run_error_storm();
      run_batch("after errors", 3, 1, 3, 0);
    end
    "reset": begin
      dma_task_t t;
      memory_setup(30, 30, 20, 1'b1, 1'b1);
      model_clear();
      for (int i = 0; i < 6; i++) begin
        make_box(t, i % 2 ? TASK_STORE : TASK_LOAD_ACT, 1'b1, 1'b0, 1'b1);
        if (t.kind == TASK_STORE) store_q.push_back(t);
        else load_q.push_back(t);
      end
      repeat ($urandom_range(50, 400)) @(posedge clk);
      $display("reset in mid-traffic, memory model reset alongside");
      do_reset(3, 1'b1);
      run_batch("after reset", 4, 2, 4, 1);
    end
    "abort": begin
      memory_setup(30, 30, 20, 1'b1, 1'b1);
      run_abort();
      run_batch("after abort", 4, 2, 4, 1);
    end
    "drop": begin
      memory_setup(30, 30, 20, 1'b1, 1'b1);
      run_drop();
      run_batch("after drop", 3, 1, 3, 0);
    end
    "bandwidth": begin
      memory_setup(200, 4, 0, 1'b0, 1'b0);
      spad_gnt_pct = 100;
      run_bandwidth();
    end
    "short_bandwidth": begin
      int latency;
      if (!$value$plusargs("latency=%d", latency)) latency = 200;
      memory_setup(latency, 4, 0, 1'b0, 1'b0);
      spad_gnt_pct = 100;
      run_short_bandwidth(latency);
    end
    "short": begin
      memory_setup(40, 4, 20, 1'b1, 1'b1);
      for (int b = 0; b < batches; b++) run_short($sformatf("short batch %0d", b), 6);
    end
    "short_errors": begin
      memory_setup(20, 4, 20, 1'b1, 1'b1);
      run_short_error("error on a gap beat", 1'b1, 1'b0);
      run_short_error("error on a joined row", 1'b0, 1'b1);
      run_short_error("decode error on a gap beat", 1'b1, 1'b1);
      run_short("after short-row errors", 4);
    end
    "burst_limit": begin
      memory_setup(30, 4, 20, 1'b1, 1'b1);
      run_burst_limit(1'b0);
      run_burst_limit(1'b1);
      run_short("after the burst limit", 4);
    end
    "far": begin
      memory_setup(30, 20, 20, 1'b1, 1'b1);
      for (int b = 0; b < batches; b++) run_far($sformatf("far batch %0d", b));
    end
    "drop_at_issue": begin
      memory_setup(30, 30, 20, 1'b1, 1'b1);
      run_drop_at_issue();
      run_short("after drop at issue", 4);
    end
    default: begin
      $display("TEST FAILED: unknown test %s", test_name);
      $finish;
    end
  endcase
  if (errors == 0) $display("TEST PASSED");
  else $display("TEST FAILED: %0d checks failed", errors);
  $finish;
end
