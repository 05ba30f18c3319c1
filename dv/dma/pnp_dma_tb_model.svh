// DMA reference model: byte-level moves from the task definition

// Expected results of the current batch
spad_word_t exp_spad[int unsigned];
bit [15:0] exp_spad_mask[int unsigned];
byte unsigned exp_mem[longint unsigned];
wbuf_word_t exp_wbuf[int unsigned];
pbuf_word_t exp_pbuf[int unsigned];
slot_e exp_load_slots[$];
idx_t exp_store_idx[$];
slot_e exp_read_slots[$];

function automatic void model_clear();
  exp_spad.delete();
  exp_spad_mask.delete();
  exp_mem.delete();
  exp_wbuf.delete();
  exp_pbuf.delete();
  exp_load_slots.delete();
  exp_store_idx.delete();
  exp_read_slots.delete();
  spad_writes.delete();
  u_mem.clear_write_counts();
endfunction

// Read one byte of memory or of the scratchpad
function automatic byte unsigned source_byte(bit from_spad, longint unsigned addr);
  spad_word_t word;
  if (from_spad) begin
    word = spad[(addr>>4)&(SPAD_WORDS-1)];
    return word[(addr&15)*8+:8];
  end
  return u_mem.read_byte(addr & ((64'd1 << AXI_AW) - 1));
endfunction

function automatic void expect_spad_byte(int unsigned word, int unsigned offset,
                                         byte unsigned value);
  spad_word_t entry;
  word = word & (SPAD_WORDS - 1);
  entry = exp_spad.exists(word) ? exp_spad[word] : '0;
  entry[offset*8+:8] = value;
  exp_spad[word] = entry;
  exp_spad_mask[word] = (exp_spad_mask.exists(word) ? exp_spad_mask[word] : 16'h0) |
      (16'h1 << offset);
endfunction

// Activation load: every pixel of the box, padding outside the image
function automatic void model_load(dma_task_t t);
  int pixel_bytes;
  byte unsigned pad;
  longint x;
  longint y;
  longint unsigned addr;
  int unsigned word;
  int unsigned offset;
  pixel_bytes = t.fp16 ? 16 : 8;
  pad = t.fp16 ? 8'h00 : t.pad_value[7:0];
  for (int p = 0; p < t.planes; p++) begin
    for (int r = 0; r < t.rows; r++) begin
      for (int c = 0; c < t.cols; c++) begin
        x = longint'(t.x0) + c;
        y = longint'(t.y0) + r;
        word = t.sp.base + p * t.sp.plane_pitch + r * t.sp.row_pitch + (t.fp16 ? c : c / 2);
        offset = t.fp16 ? 0 : (c % 2) * 8;
        for (int b = 0; b < pixel_bytes; b++) begin
          if (x >= 0 && x < t.img_w && y >= 0 && y < t.img_h) begin
            addr = t.ext_addr + longint'(p) * t.ext_plane_pitch + y * t.ext_row_pitch +
                  x * pixel_bytes + b;
            expect_spad_byte(word, offset + b, source_byte(t.spad_ext, addr));
          end else begin
            expect_spad_byte(word, offset + b, pad);
          end
        end
      end
      if (!t.fp16 && t.cols % 2 == 1) begin
        word = t.sp.base + p * t.sp.plane_pitch + r * t.sp.row_pitch + t.cols / 2;
        for (int b = 8; b < 16; b++) expect_spad_byte(word, b, pad);
      end
    end
  end
  exp_load_slots.push_back(t.slot);
endfunction

// Weight or parameter load: 32-byte words from any byte address
function automatic void model_linear(dma_task_t t);
  wbuf_word_t word;
  for (int m = 0; m < t.lin_words; m++) begin
    for (int b = 0; b < 32; b++) begin
      word[b*8+:8] = source_byte(1'b0, t.ext_addr + 32 * m + b);
    end
    if (t.kind == TASK_LOAD_WGT) exp_wbuf[(t.lin_dst+m)%(1<<WBUF_AW)] = word;
    else exp_pbuf[(t.lin_dst[7:0]+m)%(1<<PBUF_AW)] = word;
  end
  exp_load_slots.push_back(t.slot);
endfunction

// Store: every pixel of the box from the region to its destination
function automatic void model_store(dma_task_t t);
  int pixel_bytes;
  longint unsigned addr;
  int unsigned word;
  int unsigned offset;
  spad_word_t source;
  pixel_bytes = t.fp16 ? 16 : 8;
  for (int p = 0; p < t.planes; p++) begin
    for (int r = 0; r < t.rows; r++) begin
      for (int c = 0; c < t.cols; c++) begin
        word   = t.sp.base + p * t.sp.plane_pitch + r * t.sp.row_pitch + (t.fp16 ? c : c / 2);
        source = spad[word&(SPAD_WORDS-1)];
        offset = t.fp16 ? 0 : (c % 2) * 8;
        for (int b = 0; b < pixel_bytes; b++) begin
          addr = t.ext_addr + longint'(p) * t.ext_plane_pitch +
                longint'(t.y0 + r) * t.ext_row_pitch + longint'(t.x0 + c) * pixel_bytes + b;
          if (t.spad_ext) begin
            expect_spad_byte(addr[19:4], addr[3:0], source[(offset+b)*8+:8]);
          end else begin
            exp_mem[addr&((64'd1<<AXI_AW)-1)] = source[(offset+b)*8+:8];
          end
        end
      end
      if (t.spad_ext && !t.fp16 && t.cols % 2 == 1) begin
        addr = t.ext_addr + longint'(p) * t.ext_plane_pitch +
              longint'(t.y0 + r) * t.ext_row_pitch + longint'(t.x0 + t.cols) * pixel_bytes;
        for (int b = 0; b < 8; b++) expect_spad_byte(addr[19:4], addr[3:0] + b, 8'h00);
      end
    end
  end
  exp_store_idx.push_back(t.desc_idx);
  exp_read_slots.push_back(t.slot);
endfunction

// Compare every destination with the model
task automatic model_check(string what);
  int bad;
  int written;
  longint unsigned addr;
  spad_word_t got;
  bad = 0;
  foreach (exp_spad[w]) begin
    got = spad[w];
    for (int b = 0; b < 16; b++) begin
      if (exp_spad_mask[w][b] && got[b*8+:8] !== exp_spad[w][b*8+:8]) begin
        if (bad < 8) begin
          $display("ERROR %s: scratchpad word %h byte %0d is %h, expected %h", what, w, b,
                   got[b*8+:8], exp_spad[w][b*8+:8]);
        end
        bad++;
      end
    end
    if (!spad_writes.exists(w) || spad_writes[w] != 1) begin
      if (bad < 8) begin
        $display("ERROR %s: scratchpad word %h written %0d times", what, w, spad_writes.exists(w
                 ) ? spad_writes[w] : 0);
      end
      bad++;
    end
  end
  if (spad_writes.num() != exp_spad.num()) begin
    $display("ERROR %s: %0d scratchpad words written, %0d expected", what, spad_writes.num(),
             exp_spad.num());
    bad++;
  end
  foreach (exp_wbuf[w]) begin
    if (wbuf[w] !== exp_wbuf[w]) begin
      if (bad < 8)
        $display("ERROR %s: weight word %h is %h, expected %h", what, w, wbuf[w], exp_wbuf[w]);
      bad++;
    end
  end
  foreach (exp_pbuf[w]) begin
    if (pbuf[w] !== exp_pbuf[w]) begin
      if (bad < 8)
        $display("ERROR %s: parameter word %h is %h, expected %h", what, w, pbuf[w], exp_pbuf[w]);
      bad++;
    end
  end
  foreach (exp_mem[a]) begin
    if (u_mem.read_byte(a) !== exp_mem[a] || u_mem.write_count(a) != 1) begin
      if (bad < 8) begin
        $display("ERROR %s: memory byte %h is %h written %0d times, expected %h once", what, a,
                 u_mem.read_byte(a), u_mem.write_count(a), exp_mem[a]);
      end
      bad++;
    end
  end
  written = 0;
  if (u_mem.written_first(addr)) begin
    written = 1;
    while (u_mem.written_next(addr)) written++;
  end
  if (written != exp_mem.num()) begin
    $display("ERROR %s: %0d memory bytes written, %0d expected", what, written, exp_mem.num());
    bad++;
  end
  if (bad != 0) errors++;
  $display(
      "check %s: %0d scratchpad words, %0d memory bytes, %0d weight and %0d parameter words, %0d mismatches",
      what, exp_spad.num(), exp_mem.num(), exp_wbuf.num(), exp_pbuf.num(), bad);
endtask

// Expected read bursts of loads from memory, from the burst rules of the
// specification: 512-byte blocks, rows that share a burst, at most 16 rows
longint unsigned exp_ar_addr[$];
int unsigned exp_ar_len[$];
int model_joined;
int model_shared;
int model_inside;
int model_row_limit;
int model_limit_shared;
int model_shared_last;

function automatic void emit_burst(longint unsigned first_beat, longint unsigned last_beat);
  exp_ar_addr.push_back(first_beat * 32);
  exp_ar_len.push_back(int'(last_beat - first_beat));
endfunction

// One row with bytes to read; walk is its position in the walk
function automatic void burst_row(longint unsigned first_byte, longint unsigned last_byte,
                                  longint walk, ref bit open, ref longint unsigned start,
                                  ref longint unsigned prev_last, ref longint start_row);
  longint unsigned first;
  longint unsigned last;
  bit joins;
  first = first_byte >> 5;
  last  = last_byte >> 5;
  joins = open && (first >> 4) == (prev_last >> 4) && first >= prev_last &&
      first - prev_last <= 3 && walk - start_row + 1 <= 16;
  if (joins) model_joined++;
  if (joins && first == prev_last) model_shared++;
  if (joins && first == prev_last && last == first) model_inside++;
  if (open && (first >> 4) == (prev_last >> 4) && first >= prev_last && first - prev_last <= 3 &&
      walk - start_row + 1 > 16)
    model_row_limit++;
  if (open && first == prev_last && walk - start_row + 1 > 16) model_limit_shared++;
  if (joins && first == prev_last && walk - start_row + 1 == 16) model_shared_last++;
  // A row that cannot join starts its own burst at its first beat, even when
  // that beat is the open burst's last, which is then read again
  if (!joins) begin
    if (open) emit_burst(start, prev_last);
    start = first;
    start_row = walk;
  end else if (first == prev_last) begin
    // The shared beat is read once; a row that goes on past the end of its
    // block starts a new burst there
    first++;
    if (first <= last && (first >> 4) != (start >> 4)) begin
      emit_burst(start, prev_last);
      start = first;
      start_row = walk;
    end
  end
  while ((last >> 4) != (start >> 4)) begin
    emit_burst(start, start | 15);
    start = (start | 15) + 1;
    start_row = walk;
  end
  open = 1'b1;
  prev_last = last;
endfunction

function automatic void model_bursts(dma_task_t t);
  bit open;
  longint unsigned start;
  longint unsigned prev_last;
  longint start_row;
  longint walk;
  longint x_lo;
  longint x_hi;
  longint y;
  longint unsigned row_base;
  int pixel_bytes;
  if (t.spad_ext) return;
  open = 1'b0;
  start = 0;
  prev_last = 0;
  start_row = 0;
  if (t.kind == TASK_LOAD_WGT || t.kind == TASK_LOAD_PAR) begin
    if (t.lin_words != 0) begin
      burst_row(t.ext_addr, t.ext_addr + 32 * t.lin_words - 1, 0, open, start, prev_last,
                start_row);
    end
  end else begin
    pixel_bytes = t.fp16 ? 16 : 8;
    walk = 0;
    x_lo = (longint'(t.x0) < 0) ? 0 : longint'(t.x0);
    x_hi = (longint'(t.x0) + t.cols > t.img_w) ? longint'(t.img_w) : longint'(t.x0) + t.cols;
    for (int p = 0; p < t.planes; p++) begin
      for (int r = 0; r < t.rows; r++) begin
        y = longint'(t.y0) + r;
        if (y >= 0 && y < t.img_h && x_hi > x_lo) begin
          row_base = t.ext_addr + longint'(p) * t.ext_plane_pitch + y * t.ext_row_pitch;
          burst_row(row_base + x_lo * pixel_bytes, row_base + x_hi * pixel_bytes - 1, walk, open,
                    start, prev_last, start_row);
        end
        walk++;
      end
    end
  end
  if (open) emit_burst(start, prev_last);
endfunction

// Compare the read bursts issued since first with the expected list
task automatic check_bursts(string what, int first);
  int bad;
  int seen;
  bad  = 0;
  seen = ar_addr_seen.size() - first;
  if (seen != exp_ar_addr.size()) begin
    $display("ERROR %s: %0d read bursts issued, %0d expected", what, seen, exp_ar_addr.size());
    bad++;
  end
  for (int i = 0; i < seen && i < exp_ar_addr.size(); i++) begin
    if (ar_addr_seen[first+i] != addr_t'(exp_ar_addr[i]) || ar_len_seen[first+i] != exp_ar_len[i]) begin
      if (bad < 8) begin
        $display("ERROR %s: read burst %0d at %h length %0d, expected %h length %0d", what, i,
                 ar_addr_seen[first+i], ar_len_seen[first+i] + 1, exp_ar_addr[i],
                 exp_ar_len[i] + 1);
      end
      bad++;
    end
  end
  if (bad != 0) errors++;
  $display(
      "check %s: %0d read bursts, %0d mismatches; %0d rows joined a burst, %0d in a shared beat, %0d inside it, %0d held back by the row limit, %0d of them at a shared beat, %0d joined at a shared beat as the 16th row",
      what, seen, bad, model_joined, model_shared, model_inside, model_row_limit,
      model_limit_shared, model_shared_last);
  model_joined = 0;
  model_shared = 0;
  model_inside = 0;
  model_row_limit = 0;
  model_limit_shared = 0;
  model_shared_last = 0;
  exp_ar_addr.delete();
  exp_ar_len.delete();
endtask
