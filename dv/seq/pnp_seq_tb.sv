// Sequencer unit testbench

// The enumeration works in int and compares against narrow enum and struct fields
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module pnp_seq_tb;
  import pnp_pkg::*;

  localparam longint MAX_CYCLES_DEFAULT = 2_000_000;
  localparam logic [39:0] IN_ADDR = 40'h10_0000_0000;
  localparam logic [39:0] OUT_ADDR = 40'h20_0000_0000;
  localparam logic [39:0] RES_ADDR = 40'h30_0000_0000;
  localparam logic [39:0] WGT_ADDR = 40'h40_0000_0000;
  localparam logic [39:0] PAR_ADDR = 40'h50_0000_0000;
  localparam int PLANE_BYTES = 32'h0100_0000;
  localparam int ROW_BYTES = 32'h0001_0000;

  // Layer shape as the test writes it
  typedef struct {
    int mode;
    int fp16;
    int s2;
    int pad;
    int pool;
    int res;
    int stream;
    int in_w;
    int in_h;
    int in_c;
    int out_c;
    int band_rows;
    int blocks;
    int src_spad;
    int dst_spad;
    int spad_bytes;
    int region_start;
    int strip;
    int in_room;
    int keep;
    int layout;
    int sparse;
  } shape_t;

  // Sizes derived from the specification
  typedef struct {
    int k, s, p, tw, th, out_w, out_h, ib, ob, tc, tr, pw, ph, pair_bytes, taps, direct;
    int s2w, ew, eh;
    int np;
    int band_in_rows, band_in_cols, need_h;
    int stc, tc_run, batch_max;
  } geo_t;

  logic clk;
  logic rst_n;
  longint cycle;
  longint max_cycles;
  int errors;
  logic abort;
  logic drop_valid;
  idx_t drop_idx;
  logic clear;

  // Quick mode: steps retire and weight sets load at once, so format gaps are tightest
  int quick;

  // Drop, abort and reset tests on an FP16 F(4x4) layer with strips
  int fp_strip;

  // Drop, abort and reset tests with room for a kept input
  int keep_room;

  // Random layers that include stride-2 F(2x2)
  int random_s2;

  // Random layers that include SPARSE, and sparse layers to drop, abort and reset
  int random_sparse;

  // Plane pitch of the tensors in memory. With +big_pitch it is just over 2^31 bytes, so
  // two blocks of a weight group or chunk span more than 4 GiB.
  logic [31:0] plane_bytes;


  // Device ports
  logic desc_valid;
  desc_t desc;
  idx_t desc_idx;
  logic desc_ready;
  logic desc_done_valid;
  idx_t desc_done_idx;
  logic inval_valid;
  idx_t inval_idx;
  inval_e inval_code;
  logic idle;
  logic load_valid;
  dma_task_t load;
  logic load_ready;
  logic load_done_valid;
  slot_e load_done_slot;
  logic store_valid;
  dma_task_t store;
  logic store_ready;
  logic store_read_done_valid;
  slot_e store_read_done_slot;
  logic store_done_valid;
  idx_t store_done_idx;
  logic store_done_last;
  logic kreq_valid;
  kreq_t kreq;
  logic kreq_ready;
  logic kset_full;
  logic step_valid;
  step_t step;
  logic step_ready;
  logic retire_valid;
  logic retire_task_last;
  logic job_valid;
  job_t job;
  logic job_ready;
  logic drained_valid;
  logic drained_buf;
  logic job_done_valid;
  job_t job_done;
  logic stall_load;
  logic stall_store;

  pnp_seq dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_desc_valid(desc_valid),
      .i_desc(desc),
      .i_desc_idx(desc_idx),
      .o_desc_ready(desc_ready),
      .o_desc_done_valid(desc_done_valid),
      .o_desc_done_idx(desc_done_idx),
      .o_inval_valid(inval_valid),
      .o_inval_idx(inval_idx),
      .o_inval_code(inval_code),
      .i_abort(abort),
      .i_drop_valid(drop_valid),
      .i_drop_idx(drop_idx),
      .i_cons_idx('0),
      .i_ring_mask(12'hFFF),
      .i_clear(clear),
      .o_idle(idle),
      .o_load_valid(load_valid),
      .o_load(load),
      .i_load_ready(load_ready),
      .i_load_done_valid(load_done_valid),
      .i_load_done_slot(load_done_slot),
      .o_store_valid(store_valid),
      .o_store(store),
      .i_store_ready(store_ready),
      .i_store_read_done_valid(store_read_done_valid),
      .i_store_read_done_slot(store_read_done_slot),
      .i_store_done_valid(store_done_valid),
      .i_store_done_idx(store_done_idx),
      .i_store_done_last(store_done_last),
      .o_kreq_valid(kreq_valid),
      .o_kreq(kreq),
      .i_kreq_ready(kreq_ready),
      .i_kset_full(kset_full),
      .o_step_valid(step_valid),
      .o_step(step),
      .i_step_ready(step_ready),
      .i_retire_valid(retire_valid),
      .i_retire_task_last(retire_task_last),
      .o_job_valid(job_valid),
      .o_job(job),
      .i_job_ready(job_ready),
      .i_drained_valid(drained_valid),
      .i_drained_buf(drained_buf),
      .i_job_done_valid(job_done_valid),
      .i_job_done(job_done),
      .o_stall_load(stall_load),
      .o_stall_store(stall_store)
  );

  // Scoreboard slot states, read in one place
  slot_state_e [SLOTS-1:0] slot_state;
  assign slot_state = dut.slot_state;

  // Layers of the running test, by descriptor index
  shape_t shape_of[int];
  desc_t desc_tab[int];
  int done_count;
  int done_order[$];
  int store_hits[string];
  int tile_hits[string];
  longint first_load_cycle[int];
  longint done_cycle[int];

  // Clock and watchdog
  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $display("TEST FAILED: watchdog expired after %0d cycles", cycle);
      $display("layers done %0d, slots %p, load %b store %b step %b kreq %b job %b", done_count,
               slot_state, load_valid, store_valid, step_valid, kreq_valid, job_valid);
      $display("accept %0d check %0d tiler %0d busy %b count %0d", dut.acc_state_r,
               dut.u_check.state_r, dut.u_tiler.state_r, dut.tiler_busy, dut.layer_count_r);
      $finish;
    end
  end

  task automatic fail(input string what);
    errors++;
    if (errors < 20) $display("check failed at cycle %0d: %s", cycle, what);
  endtask

  // Geometry of a shape
  function automatic geo_t geo_of(input shape_t sh);
    geo_t g;
    g.direct = (sh.mode == MODE_DIRECT || sh.mode == MODE_DW || sh.mode == MODE_CONV1 ||
                sh.mode == MODE_MATMUL);
    g.k = (sh.mode == MODE_CONV1 || sh.mode == MODE_MATMUL) ? 1 : 3;
    g.s = sh.s2 ? 2 : 1;
    g.p = sh.pad;
    g.s2w = (sh.mode == MODE_WINO2 && sh.s2 != 0);
    g.tw = g.direct ? 16 : (sh.mode == MODE_WINO2 ? (g.s2w ? 3 : 2) : 4);
    g.th = g.direct ? 1 : (sh.mode == MODE_WINO2 ? (g.s2w ? 3 : 2) : 4);
    g.out_w = (sh.in_w + 2 * g.p - g.k) / g.s + 1;
    g.out_h = (sh.in_h + 2 * g.p - g.k) / g.s + 1;

    // Stride-2 F(2x2) loads the pixels that stored outputs read, no more
    g.ew = g.s2w ? min2(sh.in_w, 2 * g.out_w + 1 - g.p) : sh.in_w;
    g.eh = g.s2w ? min2(sh.in_h, 2 * g.out_h + 1 - g.p) : sh.in_h;
    g.ib = (sh.in_c + 7) / 8;
    g.ob = (sh.out_c + 7) / 8;
    g.pw = g.out_w / 2;
    g.ph = g.out_h / 2;
    // Rows that some stored output pixel needs
    g.need_h = sh.pool ? 2 * g.ph : g.out_h;
    g.tc = (g.out_w + g.tw - 1) / g.tw;
    g.tr = (g.need_h + g.th - 1) / g.th;
    if (sh.mode == MODE_CONV1 || sh.mode == MODE_MATMUL) g.pair_bytes = 64;
    else if (sh.mode == MODE_DW) g.pair_bytes = 96;
    else g.pair_bytes = 576;
    if (sh.fp16) g.pair_bytes = (sh.mode == MODE_DW) ? 160 : 2 * g.pair_bytes;

    // A sparse set serves one output block and one pair of input blocks
    g.np = (g.ib + 1) / 2;
    if (sh.sparse) g.pair_bytes = 1664;
    // Passes per input block: taps, F(4x4) position rounds or stride-2 phases
    g.taps = (sh.mode == MODE_DIRECT || sh.mode == MODE_DW) ? 9 :
        (sh.mode == MODE_WINO4 ? 3 : (g.s2w ? 4 : 1));
    g.band_in_rows = (sh.band_rows * g.th - 1) * g.s + g.k;

    // Regions hold one column strip
    g.stc = (sh.strip == 0 || sh.strip >= g.tc) ? g.tc : sh.strip;
    g.band_in_cols = (g.stc * g.tw - 1) * g.s + g.k;

    // Tile columns run: a last strip with no pooled output column is not run
    g.tc_run = g.tc;
    if (sh.pool != 0) begin
      for (int c0 = 0; c0 < g.tc; c0 += g.stc) begin
        if (c0 * g.tw / 2 >= g.pw) begin
          g.tc_run = c0;
          break;
        end
      end
    end
    g.batch_max = (sh.mode == MODE_WINO4) ? 16 : 64;
    return g;
  endfunction

  // Depthwise layers run in the resident order whatever STREAM says
  function automatic int runs_stream(input shape_t sh);
    return (sh.stream != 0 && sh.mode != MODE_DW) ? 1 : 0;
  endfunction

  function automatic int words_of(input int px, input int fp16);
    return fp16 ? px : (px + 1) / 2;
  endfunction

  // Planes desc_of gives each IN region; with in_room a streaming layer gets room for IB
  function automatic int in_planes_of(input shape_t sh, input int stream);
    geo_t g;
    g = geo_of(sh);
    if (stream == 0) return (sh.mode == MODE_DW) ? sh.blocks : g.ib;
    return (sh.in_room != 0 || sh.blocks >= g.ib) ? g.ib : sh.blocks;
  endfunction

  // Balanced chunks: sizes of the n = ceil(IB/BLOCKS) chunks, larger ones first
  function automatic int chunk_size(input int ib, input int blocks, input int c);
    int n;
    n = (ib + blocks - 1) / blocks;
    return ib / n + ((c < ib % n) ? 1 : 0);
  endfunction

  // Sparse chunks in pairs: n = ceil(NP/(BLOCKS/2)), or one when BLOCKS covers IB
  function automatic int chunk_pairs(input int ib, input int blocks, input int c);
    int n, np;
    np = (ib + 1) / 2;
    n  = (blocks >= ib) ? 1 : (np + blocks / 2 - 1) / (blocks / 2);
    return np / n + ((c < np % n) ? 1 : 0);
  endfunction

  // Weight blocks or sets of one output block
  function automatic int sets_per_ob(input shape_t sh);
    geo_t g;
    g = geo_of(sh);
    if (sh.mode == MODE_DW) return 1;
    return sh.sparse ? g.np : g.ib;
  endfunction

  // Lanes of input block cb below IN_C
  function automatic logic [7:0] lanes_of(input shape_t sh, input int cb);
    geo_t g;
    g = geo_of(sh);
    if (cb >= g.ib) return 8'h00;
    return (cb == g.ib - 1 && sh.in_c % 8 != 0) ? 8'((1 << (sh.in_c % 8)) - 1) : 8'hFF;
  endfunction

  // KEEP takes effect only in a layer that streams
  function automatic int keeps_input(input shape_t sh, input desc_t d);
    return (runs_stream(sh) && d.keep) ? 1 : 0;
  endfunction

  // First of checks 10, 11 and 13 that the IN regions fail with IB planes, or 0
  function automatic int keep_check(input shape_t sh, input desc_t d);
    geo_t g;
    longint lo[8], hi[8];
    bit used[8];
    longint ext, bytes;
    int rows, ro_planes;
    bit fit, overlap, pitch;
    g = geo_of(sh);
    pitch = g.ib > 1 && longint'(d.in_pp) < longint'(g.band_in_rows) * d.in_rp;
    ext = longint'(g.ib - 1) * d.in_pp + longint'(g.band_in_rows - 1) * d.in_rp +
        words_of(g.band_in_cols, sh.fp16) - 1;
    ro_planes = g.ob;
    rows = sh.band_rows * g.th;
    fit = 0;
    for (int k = 0; k < 2; k++) begin
      used[k] = 1;
      lo[k]   = d.in_base[k];
      hi[k]   = lo[k] + ext;
      if (hi[k] > 65535) fit = 1;
      used[2+k] = sh.res != 0;
      lo[2+k] = d.res_base[k];
      hi[2+k] = lo[2+k] + longint'(ro_planes - 1) * d.res_pp + longint'(rows - 1) * d.res_rp +
          words_of(g.stc * g.tw, sh.fp16) - 1;
      used[4+k] = 1;
      lo[4+k] = d.out_base[k];
      hi[4+k] = lo[4+k] + longint'(ro_planes - 1) * d.out_pp +
          longint'((sh.pool ? rows / 2 : rows) - 1) * d.out_rp +
          words_of(sh.pool ? g.stc * g.tw / 2 : g.stc * g.tw, sh.fp16) - 1;
    end
    used[6] = sh.src_spad != 0;
    bytes = longint'(d.in_addr[19:0]);
    lo[6] = bytes / 16;
    hi[6] = (bytes + longint'(g.ib - 1) * d.in_plane_pitch + longint'(sh.in_h - 1) * d.in_row_pitch +
             sh.in_w * (sh.fp16 ? 16 : 8) - 1) / 16;
    used[7] = sh.dst_spad != 0;
    bytes = longint'(d.out_addr[19:0]);
    lo[7] = bytes / 16;
    hi[7] = (bytes + longint'(g.ob - 1) * d.out_plane_pitch +
             longint'((sh.pool ? g.ph : g.out_h) - 1) * d.out_row_pitch +
             words_of(sh.pool ? g.pw : g.out_w, sh.fp16) * 16 - 1) / 16;
    overlap = 0;
    for (int a = 0; a < 2; a++)
    for (int b = a + 1; b < 8; b++) if (used[b] && lo[a] <= hi[b] && lo[b] <= hi[a]) overlap = 1;
    if (fit) return 10;
    if (overlap) return 11;
    if (pitch) return 13;
    return 0;
  endfunction

  // Descriptor with regions packed one after another from word 0
  function automatic desc_t desc_of(input shape_t sh, input int start);
    desc_t d;
    geo_t  g;
    int in_planes, ro_planes, at, rp, pp, rows;
    g = geo_of(sh);
    d = '0;
    d.mode = mode_e'(sh.mode);
    d.mode_bad = sh.mode > 5;
    d.fp16 = sh.fp16;
    d.stride2 = sh.s2;
    d.pad = sh.pad;
    d.stream = sh.stream;
    d.keep = sh.keep;
    d.sparse = sh.sparse;
    d.src_spad = sh.src_spad;
    d.dst_spad = sh.dst_spad;
    d.in_w = sh.in_w;
    d.in_h = sh.in_h;
    d.in_c = sh.in_c;
    d.out_c = sh.out_c;
    d.band_rows = sh.band_rows;
    d.blocks = sh.blocks;
    d.strip_tiles = sh.strip;
    d.post.pool = pool_e'(sh.pool);
    d.post.res_en = sh.res;
    d.post.zp_in = 8'sd3;
    d.in_addr = IN_ADDR;
    d.in_row_pitch = ROW_BYTES;
    d.in_plane_pitch = plane_bytes;
    d.out_addr = OUT_ADDR;
    d.out_row_pitch = ROW_BYTES;
    d.out_plane_pitch = plane_bytes;
    d.res_addr = RES_ADDR;

    // Resident tensors, one pixel block row per 16-byte multiple
    if (sh.src_spad != 0) begin
      d.in_addr = 40'(sh.spad_bytes);
      d.in_row_pitch = ((sh.in_w * (sh.fp16 ? 16 : 8)) + 15) / 16 * 16;
      d.in_plane_pitch = d.in_row_pitch * sh.in_h;
    end
    if (sh.dst_spad != 0) begin
      d.out_addr = 40'(sh.spad_bytes);
      d.out_row_pitch = (((sh.pool ? g.pw : g.out_w) * (sh.fp16 ? 16 : 8)) + 15) / 16 * 16;
      d.out_plane_pitch = d.out_row_pitch * (sh.pool ? g.ph : g.out_h);
    end
    d.res_row_pitch = ROW_BYTES;
    d.res_plane_pitch = plane_bytes;
    d.wgt_addr = WGT_ADDR;
    d.par_addr = PAR_ADDR;
    in_planes = in_planes_of(sh, runs_stream(sh));
    ro_planes = runs_stream(sh) ? g.ob : sh.blocks;
    at = start;
    rp = words_of(g.band_in_cols, sh.fp16);
    pp = rp * g.band_in_rows;
    d.in_rp = rp;
    d.in_pp = pp;
    d.in_base[0] = at;
    at += pp * in_planes;
    d.in_base[1] = at;
    at += pp * in_planes;
    rp = words_of(g.stc * g.tw, sh.fp16);
    rows = sh.band_rows * g.th;
    d.res_rp = rp;
    d.res_pp = rp * rows;
    if (sh.res) begin
      d.res_base[0] = at;
      at += rp * rows * ro_planes;
      d.res_base[1] = at;
      at += rp * rows * ro_planes;
    end
    rp = words_of(sh.pool ? g.stc * g.tw / 2 : g.stc * g.tw, sh.fp16);
    rows = sh.pool ? rows / 2 : rows;
    d.out_rp = rp;
    d.out_pp = rp * rows;
    d.out_base[0] = at;
    at += rp * rows * ro_planes;
    d.out_base[1] = at;

    // Layouts whose IN regions cannot hold IB planes: IN1 would run past the last
    // word, or the plane pitch is below the plane size
    if (sh.layout == 1) begin
      g = geo_of(sh);
      d.in_base[1] = 65536 -
          ((in_planes_of(sh, 0) < sh.blocks ? in_planes_of(sh, 0) : sh.blocks) - 1) * d.in_pp -
          (g.band_in_rows - 1) * d.in_rp - words_of(g.band_in_cols, sh.fp16);
    end
    if (sh.layout == 2) d.in_pp = 1;
    return d;
  endfunction

  // Loop nest model: the tasks and steps each layer must issue, in order
  typedef enum {
    E_WGT,
    E_PAR,
    E_IN,
    E_RES,
    E_STORE
  } exp_kind_e;

  typedef struct {
    int idx;
    int first;
    int count;
    int x0, y0, cols, rows;
    int last;
  } exp_task_t;

  // In a sparse pass ib is block 2j and ib2 block 2j + 1, or -1 past IB
  typedef struct {
    int idx;
    int ob,  ib, ib2, tap;
    int x,   y,  ox,  oy;
    int row;
    int add;
  } exp_step_t;

  exp_task_t exp_task_q[exp_kind_e][$];
  int exp_in_loads[int];
  exp_step_t exp_step_q[$];
  int model_on = 1;
  int model_steps;
  int model_tasks;

  function automatic int min2(input int a, input int b);
    return (a < b) ? a : b;
  endfunction

  function automatic exp_task_t etask(input int idx, input int first, input int count, input int x0,
                                      input int y0, input int cols, input int rows, input int last);
    exp_task_t e;
    e.idx = idx;
    e.first = first;
    e.count = count;
    e.x0 = x0;
    e.y0 = y0;
    e.cols = cols;
    e.rows = rows;
    e.last = last;
    return e;
  endfunction

  // Tiles of one batch in issue order, as (tile row, tile column) pairs inside the band
  typedef struct {
    int tr;
    int tc;
  } tile_pos_t;

  // Batches of one band of one strip
  task automatic model_batches(input shape_t sh, input geo_t g, input int ntr, input int sc,
                               output tile_pos_t batches[$][$]);
    int pairs, rows_per, seg;
    batches.delete();
    pairs = (sh.pool != 0 && g.direct);
    if ((pairs ? 2 * sc : sc) <= g.batch_max) begin
      // Whole tile rows, or row pairs with pooling in a direct mode
      rows_per = pairs ? 2 * (g.batch_max / (2 * sc)) : g.batch_max / sc;
      for (int r0 = 0; r0 < ntr; r0 += rows_per) begin
        tile_pos_t b[$];
        int nr;
        nr = min2(rows_per, ntr - r0);
        if (pairs) begin
          for (int p = 0; p < nr; p += 2)
          for (int c = 0; c < sc; c++) begin
            b.push_back('{r0 + p, c});
            b.push_back('{r0 + p + 1, c});
          end
        end else begin
          for (int r = 0; r < nr; r++) for (int c = 0; c < sc; c++) b.push_back('{r0 + r, c});
        end
        batches.push_back(b);
      end
    end else begin
      // Row segments starting at even tile columns
      seg = pairs ? 32 : g.batch_max;
      for (int r0 = 0; r0 < ntr; r0 += (pairs ? 2 : 1)) begin
        for (int c0 = 0; c0 < sc; c0 += seg) begin
          tile_pos_t b[$];
          for (int c = c0; c < min2(c0 + seg, sc); c++) begin
            b.push_back('{r0, c});
            if (pairs) b.push_back('{r0 + 1, c});
          end
          batches.push_back(b);
        end
      end
    end
  endtask

  // Passes of one accumulation over a batch
  task automatic model_acc(input int idx, input shape_t sh, input geo_t g, input int ob,
                           input int ib0, input int nib, input int first_chunk, input int band_tr0,
                           input int strip_tc0, input tile_pos_t b[$]);
    for (int ib = ib0; ib < ib0 + nib; ib += (sh.sparse ? 2 : 1)) begin
      for (int tap = 0; tap < g.taps; tap++) begin
        foreach (b[n]) begin
          exp_step_t e;
          e.idx = idx;
          e.ob  = ob;
          e.ib  = ib;
          e.ib2 = (sh.sparse && ib + 1 < g.ib) ? ib + 1 : -1;
          e.tap = tap;
          e.ox  = b[n].tc * g.tw;
          e.oy  = b[n].tr * g.th;
          e.x   = (strip_tc0 + b[n].tc) * g.tw;
          e.y   = (band_tr0 + b[n].tr) * g.th;
          e.row = n + ((sh.mode == MODE_WINO4) ? 16 * tap : 0);
          // The first input block's pass writes: of tap 0, or of each round in F(4x4)
          e.add = !(first_chunk && ib == ib0 && (sh.mode == MODE_WINO4 || tap == 0));
          exp_step_q.push_back(e);
          model_steps++;
        end
      end
    end
  endtask

  // Expected tasks and steps of one layer, from the loop orders of the specification
  task automatic model_layer(input int idx);
    shape_t sh;
    geo_t   g;
    int ibp, dw, stream, keep, in_cols, in_x0, tc0, sc;
    sh = shape_of[idx];
    g = geo_of(sh);
    dw = (sh.mode == MODE_DW);
    ibp = sets_per_ob(sh);
    stream = runs_stream(sh);
    keep = keeps_input(sh, desc_tab[idx]);
    exp_in_loads[idx] = 0;
    for (tc0 = 0; tc0 < g.tc_run; tc0 += g.stc) begin
      int last_strip, st_x0, st_cols, w, h;
      sc = min2(g.stc, g.tc - tc0);
      last_strip = (tc0 + g.stc >= g.tc_run);
      in_x0 = tc0 * g.tw * g.s - g.p;
      in_cols = (sc * g.tw - 1) * g.s + g.k;
      w = sh.pool ? g.pw : g.out_w;
      h = sh.pool ? g.ph : g.out_h;
      st_x0 = sh.pool ? tc0 * g.tw / 2 : tc0 * g.tw;
      st_cols = min2(sh.pool ? sc * g.tw / 2 : sc * g.tw, w - st_x0);
      for (int ob0 = 0; ob0 < g.ob; ob0 += (stream ? g.ob : sh.blocks)) begin
        int nob;
        nob = stream ? g.ob : min2(sh.blocks, g.ob - ob0);
        if (!stream) begin
          exp_task_q[E_WGT].push_back(etask(idx, ob0 * ibp, nob * ibp, 0, 0, 0, 0, 0));
          exp_task_q[E_PAR].push_back(etask(idx, ob0, nob, 0, 0, 0, 0, 0));
        end
        for (int tr0 = 0; tr0 < g.tr; tr0 += sh.band_rows) begin
          int ntr, st_y0, st_rows;
          tile_pos_t batches[$][$];
          ntr = min2(sh.band_rows, g.tr - tr0);
          if (!stream || keep) exp_in_loads[idx]++;
          if (!stream || keep)
            exp_task_q[E_IN].push_back(etask(
                                       idx,
                                       dw ? ob0 : 0,
                                       dw ? nob : g.ib,
                                       in_x0,
                                       tr0 * g.th * g.s - g.p,
                                       in_cols,
                                       (ntr * g.th - 1) * g.s + g.k,
                                       0
                                       ));
          if (sh.res)
            exp_task_q[E_RES].push_back(
                etask(idx, ob0, nob, tc0 * g.tw, tr0 * g.th, sc * g.tw, ntr * g.th, 0));
          model_batches(sh, g, ntr, sc, batches);
          foreach (batches[n]) begin
            for (int ob = ob0; ob < ob0 + nob; ob++) begin
              if (!stream) begin
                model_acc(idx, sh, g, ob, dw ? ob : 0, dw ? 1 : g.ib, 1, tr0, tc0, batches[n]);
              end else begin
                int bt_tr0, bt_rows;
                bt_tr0  = tr0 + batches[n][0].tr;
                bt_rows = batches[n][batches[n].size()-1].tr - batches[n][0].tr + 1;
                exp_task_q[E_PAR].push_back(etask(idx, ob, 1, 0, 0, 0, 0, 0));
                for (int c = 0, ib0 = 0; ib0 < g.ib; c++) begin
                  int nib;
                  if (sh.sparse) begin
                    nib = min2(2 * chunk_pairs(g.ib, sh.blocks, c), g.ib - ib0);
                    exp_task_q[E_WGT].push_back(
                        etask(idx, ob * ibp + ib0 / 2, (nib + 1) / 2, 0, 0, 0, 0, 0));
                  end else begin
                    nib = chunk_size(g.ib, sh.blocks, c);
                    exp_task_q[E_WGT].push_back(etask(idx, ob * ibp + ib0, nib, 0, 0, 0, 0, 0));
                  end
                  if (!keep) exp_in_loads[idx]++;
                  if (!keep)
                    exp_task_q[E_IN].push_back(etask(
                                               idx,
                                               ib0,
                                               nib,
                                               in_x0,
                                               bt_tr0 * g.th * g.s - g.p,
                                               in_cols,
                                               (bt_rows * g.th - 1) * g.s + g.k,
                                               0
                                               ));
                  model_acc(idx, sh, g, ob, ib0, nib, ib0 == 0, tr0, tc0, batches[n]);
                  ib0 += nib;
                end
              end
            end
          end
          st_y0   = sh.pool ? tr0 * g.th / 2 : tr0 * g.th;
          st_rows = min2(sh.pool ? ntr * g.th / 2 : ntr * g.th, h - st_y0);
          exp_task_q[E_STORE].push_back(etask(
                                        idx,
                                        ob0,
                                        nob,
                                        st_x0,
                                        st_y0,
                                        st_cols,
                                        st_rows,
                                        last_strip && (ob0 + nob == g.ob) && (tr0 + ntr == g.tr)
                                        ));
        end
      end
    end
  endtask

  // Compare an issued task with the next one the model expects
  task automatic expect_task(input exp_kind_e kind, input exp_task_t got);
    exp_task_t e;
    if (!model_on) return;
    if (exp_task_q[kind].size() == 0) begin
      fail($sformatf("unexpected %s task of layer %0d", kind.name(), got.idx));
      return;
    end
    e = exp_task_q[kind].pop_front();
    model_tasks++;
    if (e.idx != got.idx || e.first != got.first || e.count != got.count || e.x0 != got.x0 ||
        e.y0 != got.y0 || e.cols != got.cols || e.rows != got.rows || e.last != got.last)
      fail($sformatf("%s task: got %p, expected %p", kind.name(), got, e));
  endtask

  task automatic expect_step(input exp_step_t got);
    exp_step_t e;
    if (!model_on) return;
    if (exp_step_q.size() == 0) begin
      fail($sformatf("unexpected step of layer %0d", got.idx));
      return;
    end
    e = exp_step_q.pop_front();
    if (e.idx != got.idx || e.ob != got.ob || e.ib != got.ib || e.ib2 != got.ib2 || e.tap != got.tap ||
        e.x != got.x || e.y != got.y || e.ox != got.ox || e.oy != got.oy || e.row != got.row ||
        e.add != got.add)
      fail($sformatf("step: got %p, expected %p", got, e));
  endtask

  task automatic model_drained();
    if (!model_on) return;
    foreach (exp_task_q[k])
      if (exp_task_q[k].size() != 0)
        fail($sformatf("%0d %s tasks never issued", exp_task_q[k].size(), k.name()));
    if (exp_step_q.size() != 0) fail($sformatf("%0d steps never issued", exp_step_q.size()));
    $display("model: %0d steps and %0d tasks matched", model_steps, model_tasks);
  endtask

  // DMA model
  typedef struct {
    longint due;
    slot_e  slot;
    idx_t   idx;
    logic   last;
  } dma_done_t;

  dma_done_t load_q[$];
  dma_done_t read_q[$];
  dma_done_t write_q[$];
  int hold_done_idx;
  dma_task_t in_load[2];
  dma_task_t wgt_load[2];
  dma_task_t par_load[2];
  dma_task_t res_load[2];
  int last_stores[int];
  int issued_after_drop;
  longint drop_cycle;
  int in_loads[int];
  longint in_blocks[int];

  // Take no task during an abort, as the DMA does
  logic load_offer;
  logic store_offer;
  assign load_ready  = load_offer && !abort;
  assign store_ready = store_offer && !abort;

  always @(posedge clk) begin
    load_offer <= ($urandom % 4) != 0;
    store_offer <= ($urandom % 4) != 0;
    load_done_valid <= 1'b0;
    store_read_done_valid <= 1'b0;
    store_done_valid <= 1'b0;
    if (rst_n) begin
      if (load_valid && load_ready) begin
        dma_done_t e;
        if (slot_state[load.slot] != SLOT_FREE) fail("load into a slot that is not free");
        if (!first_load_cycle.exists(load.desc_idx)) first_load_cycle[load.desc_idx] = cycle;
        check_load(load);
        observe_load(load);
        if (load.kind == TASK_LOAD_WGT) wgt_load[load.slot==SLOT_WGT1] = load;
        if (load.kind == TASK_LOAD_PAR) par_load[load.slot==SLOT_PAR1] = load;
        if (load.kind == TASK_LOAD_ACT && (load.slot == SLOT_RES0 || load.slot == SLOT_RES1))
          res_load[load.slot==SLOT_RES1] = load;
        if (load.kind == TASK_LOAD_ACT && (load.slot == SLOT_IN0 || load.slot == SLOT_IN1))
          in_load[load.slot==SLOT_IN1] = load;
        e.due  = cycle + 2 + $urandom % 40;
        e.slot = load.slot;
        load_q.push_back(e);
      end
      if (store_valid && store_ready) begin
        dma_done_t e;
        if (slot_state[store.slot] != SLOT_READY) fail("store from a slot that is not full");
        mark_store(store);
        observe_store(store);
        e.due  = cycle + 2 + $urandom % 30;
        e.slot = store.slot;
        e.idx  = store.desc_idx;
        e.last = store.desc_last;
        read_q.push_back(e);
      end
      if (load_q.size() != 0 && load_q[0].due <= cycle) begin
        load_done_valid <= 1'b1;
        load_done_slot  <= load_q[0].slot;
        void'(load_q.pop_front());
      end
      if (read_q.size() != 0 && read_q[0].due <= cycle) begin
        dma_done_t e;
        e = read_q.pop_front();
        store_read_done_valid <= 1'b1;
        store_read_done_slot  <= e.slot;
        e.due = cycle + 1 + $urandom % 30;
        write_q.push_back(e);
      end
      if (write_q.size() != 0 && write_q[0].due <= cycle &&
          !(write_q[0].last && write_q[0].idx == hold_done_idx)) begin
        store_done_valid <= 1'b1;
        store_done_idx   <= write_q[0].idx;
        store_done_last  <= write_q[0].last;
        void'(write_q.pop_front());
      end
    end
  end

  // Issued loads and stores in the model's terms
  task automatic observe_load(input dma_task_t t);
    shape_t sh;
    geo_t   g;
    desc_t  d;
    sh = shape_of[t.desc_idx];
    g  = geo_of(sh);
    d  = desc_tab[t.desc_idx];
    unique case (t.kind)
      TASK_LOAD_WGT:
      expect_task(E_WGT, etask(
                  t.desc_idx,
                  int'((t.ext_addr - WGT_ADDR) / g.pair_bytes),
                  int'(t.lin_words) * 32 / g.pair_bytes,
                  0,
                  0,
                  0,
                  0,
                  0
                  ));
      TASK_LOAD_PAR:
      expect_task(
          E_PAR, etask(
          t.desc_idx, int'((t.ext_addr - PAR_ADDR) / 128), int'(t.lin_words) / 4, 0, 0, 0, 0, 0));
      default: begin
        if (t.slot == SLOT_IN0 || t.slot == SLOT_IN1)
          expect_task(E_IN, etask(
                      t.desc_idx,
                      int'((t.ext_addr - d.in_addr) / d.in_plane_pitch),
                      int'(t.planes),
                      int'(t.x0),
                      int'(t.y0),
                      int'(t.cols),
                      int'(t.rows),
                      0
                      ));
        else
          expect_task(E_RES, etask(
                      t.desc_idx,
                      int'((t.ext_addr - d.res_addr) / d.res_plane_pitch),
                      int'(t.planes),
                      int'(t.x0),
                      int'(t.y0),
                      int'(t.cols),
                      int'(t.rows),
                      0
                      ));
      end
    endcase
  endtask

  task automatic observe_store(input dma_task_t t);
    desc_t d;
    d = desc_tab[t.desc_idx];
    expect_task(E_STORE, etask(
                t.desc_idx,
                int'((t.ext_addr - d.out_addr) / d.out_plane_pitch),
                int'(t.planes),
                int'(t.x0),
                int'(t.y0),
                int'(t.cols),
                int'(t.rows),
                int'(t.desc_last)
                ));
  endtask

  // Output pixels a store writes
  task automatic mark_store(input dma_task_t t);
    shape_t sh;
    geo_t   g;
    int cb0, w, h;
    sh = shape_of[t.desc_idx];
    g = geo_of(sh);
    w = sh.pool ? g.pw : g.out_w;
    h = sh.pool ? g.ph : g.out_h;
    cb0 = int'((t.ext_addr - desc_tab[t.desc_idx].out_addr) / desc_tab[t.desc_idx].out_plane_pitch);
    if (last_stores.exists(t.desc_idx)) fail("store after the last store of its layer");
    if (t.desc_last) last_stores[t.desc_idx] = 1;
    if ((t.ext_addr - desc_tab[t.desc_idx].out_addr) % desc_tab[t.desc_idx].out_plane_pitch != 0)
      fail("store off a plane");
    if (t.spad_ext != sh.dst_spad || t.fp16 != sh.fp16) fail("store flags");
    if (t.img_w != w || t.img_h != h) fail("store image size");
    if (t.sp.base != desc_tab[t.desc_idx].out_base[t.slot==SLOT_OUT1]) fail("store region");
    for (int p = 0; p < t.planes; p++) begin
      for (int r = 0; r < t.rows; r++) begin
        for (int c = 0; c < t.cols; c++) begin
          string key;
          int x, y;
          x = int'(t.x0) + c;
          y = int'(t.y0) + r;
          if (x < 0 || x >= w || y < 0 || y >= h || cb0 + p >= g.ob)
            fail("store outside the image");
          key = $sformatf("%0d/%0d/%0d/%0d", t.desc_idx, cb0 + p, y, x);
          if (store_hits.exists(key)) store_hits[key]++;
          else store_hits[key] = 1;
        end
      end
    end
  endtask

  // Kernel transform model: one shadow set
  typedef enum {
    K_EMPTY,
    K_LOADING,
    K_FULL
  } kstate_e;
  kstate_e kstate;
  longint kdue;
  logic kswapped;
  kreq_t kreq_q[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      kstate <= K_EMPTY;
      kreq_ready <= 1'b0;
      kset_full <= 1'b0;
      kswapped <= 1'b0;
    end else begin
      kreq_ready <= (kstate == K_EMPTY) && ($urandom % 3 != 0);
      if (kreq_valid && kreq_ready) begin
        kreq_q.push_back(kreq);
        if (slot_state[kreq.half?SLOT_WGT1 : SLOT_WGT0] != SLOT_USER)
          fail("kernel transform reads a weight half compute does not own");
        kstate <= K_LOADING;
        kdue <= quick ? cycle + 1 : cycle + 3 + $urandom % 20;
        kreq_ready <= 1'b0;
      end else if (kstate == K_LOADING && kdue <= cycle) begin
        kstate <= K_FULL;
        kset_full <= 1'b1;
        kswapped <= 1'b0;
      end else if (kstate == K_FULL && kswapped && kdue <= cycle) begin
        kstate <= K_EMPTY;
        kset_full <= 1'b0;
      end
      if (step_valid && step_ready && step.swap) begin
        if (kstate != K_FULL || kswapped) fail("swap without a loaded weight set");
        kswapped <= 1'b1;
        kdue <= cycle + 1 + $urandom % 4;
      end
    end
  end

  // Accumulation bookkeeping
  typedef struct {
    int valid;
    job_t job;
    int layer;
    int ob;
    int passes[string];
    int tile_row[string];
    int rows_written[int];
    longint row_step[int];
    int pass_tiles;
    int first_tiles;
    string tiles[$];
  } acc_rec_t;

  acc_rec_t acc[2];
  kreq_t cur_kreq;
  int cur_pass_tiles;
  string cur_pass_key;
  int cur_ob;
  int cur_ib;
  int cur_tap;
  int prev_x;
  int prev_y;
  longint step_no;
  logic last_fp16 = 1'b0;

  // Array side: steps, retire, drain and post-processing
  typedef struct {
    longint due;
    logic   task_last;
    logic   drain;
    logic   buffer;
    logic   fp16;
  } retire_t;

  // Array occupancy: a step enters the array the cycle after its retire is seen and
  // leaves MAC_LAT or MAC_LAT_FP cycles later
  localparam int RETIRE_LEAD = 1;
  longint array_leave = -1;
  logic array_fp16 = 1'b0;
  int format_changes[2];
  longint fp_fire_cycle = -1;
  int fp_steps;

  retire_t retire_q[$];
  retire_t drain_q[$];
  job_t post_q[$];
  longint post_due[$];

  always @(posedge clk) begin
    step_ready <= ($urandom % 5) != 0;
    job_ready <= ($urandom % 3) != 0;
    retire_valid <= 1'b0;
    drained_valid <= 1'b0;
    job_done_valid <= 1'b0;
    if (rst_n) begin
      if (job_valid && job_ready) begin
        if (acc[job.buffer].valid) fail("job for a buffer still in use");
        acc[job.buffer].passes.delete();
        acc[job.buffer].tile_row.delete();
        acc[job.buffer].rows_written.delete();
        acc[job.buffer].row_step.delete();
        acc[job.buffer].tiles.delete();
        acc[job.buffer].valid = 1;
        acc[job.buffer].job = job;
        acc[job.buffer].layer = job.desc_idx;
        acc[job.buffer].ob = -1;
      end
      if (step_valid && step_ready) check_step(step);
      if (retire_q.size() != 0 && retire_q[0].due <= cycle) begin
        retire_t r;
        r = retire_q.pop_front();
        retire_valid <= 1'b1;
        retire_task_last <= r.task_last;
        begin
          longint enter;
          enter = cycle + 1 + RETIRE_LEAD;
          if (array_leave >= 0 && r.fp16 != array_fp16) begin
            if (enter <= array_leave)
              fail($sformatf(
                   "format change: step enters at %0d, the last %s step leaves at %0d",
                   enter,
                   array_fp16 ? "FP16" : "INT8",
                   array_leave
                   ));
            format_changes[r.fp16]++;
            $display("format change at cycle %0d: %0d cycles after the array emptied", cycle,
                     enter - array_leave);
          end
          array_fp16  = r.fp16;
          array_leave = enter + (r.fp16 ? MAC_LAT_FP : MAC_LAT);
        end
        if (r.drain) begin
          r.due = cycle + 4 + $urandom % 40;
          drain_q.push_back(r);
        end
      end
      if (drain_q.size() != 0 && drain_q[0].due <= cycle) begin
        retire_t r;
        r = drain_q.pop_front();
        drained_valid <= 1'b1;
        drained_buf   <= r.buffer;
        begin
          job_t j;
          j = acc[r.buffer].job;
          if (slot_state[j.par_half?SLOT_PAR1 : SLOT_PAR0] != SLOT_USER)
            fail("post-processing reads parameters it does not own");
          if (j.post.res_en && slot_state[j.res_half?SLOT_RES1 : SLOT_RES0] != SLOT_USER)
            fail("post-processing reads a residual region it does not own");
          if (slot_state[j.out_half?SLOT_OUT1 : SLOT_OUT0] != SLOT_USER)
            fail("post-processing writes an output region it does not own");
        end
        post_q.push_back(acc[r.buffer].job);
        post_due.push_back(cycle + 2 + $urandom % 20);
        acc[r.buffer].valid = 0;
      end
      if (post_q.size() != 0 && post_due[0] <= cycle) begin
        job_done_valid <= 1'b1;
        job_done <= post_q.pop_front();
        void'(post_due.pop_front());
      end
    end
  end

  // Passes of one accumulation
  function automatic int passes_of(input shape_t sh);
    return sets_per_ob(sh) * geo_of(sh).taps;
  endfunction

  // One step against the enumeration of the specification
  task automatic check_step(input step_t st);
    retire_t r;
    r.due = quick ? cycle + 1 + $urandom % 2 : cycle + 3 + $urandom % 12;
    r.task_last = st.task_last;
    r.drain = st.acc_last;
    r.buffer = st.buffer;
    r.fp16 = st.fp16;
    if (fp_fire_cycle >= 0 && cycle - fp_fire_cycle < FP_STEP_CYCLES)
      fail($sformatf("step %0d cycles after an FP16 step", cycle - fp_fire_cycle));
    if (st.fp16) begin
      fp_fire_cycle = cycle;
      fp_steps++;
    end
    retire_q.push_back(r);
    if (st.swap) begin
      if (kreq_q.size() == 0) begin
        fail("swap with no kernel request");
        return;
      end
      cur_kreq = kreq_q.pop_front();
      cur_pass_tiles = 0;
      if (cur_kreq.buffer != st.buffer) fail("kernel request for another buffer");
    end
    step_no++;
    if (st.fp16 != last_fp16 && retire_q.size() != 1) fail("format change with steps in flight");
    last_fp16 = st.fp16;
    if (st.idle) begin
      if (st.acc_last || st.task_last || st.swap) fail("idle step with a mark");
      return;
    end
    if (!acc[st.buffer].valid) begin
      fail("step before its job");
      return;
    end
    begin
      int layer, h, plane, cb, pair, x, y, img_x, img_y, kx, ky;
      shape_t sh;
      geo_t g;
      dma_task_t il;
      longint waddr;
      string tile;
      layer = acc[st.buffer].layer;
      sh = shape_of[layer];
      g = geo_of(sh);

      // Weights: pair block read by this pass
      waddr = longint'(wgt_load[cur_kreq.half].ext_addr) + longint'(cur_kreq.word) * 32;
      pair = int'((waddr - longint'(WGT_ADDR)) / g.pair_bytes);
      if ((waddr - longint'(WGT_ADDR)) % g.pair_bytes != 0) fail("weight word off a pair block");
      if (sh.mode == MODE_DW) begin
        cur_ob = pair;
        cur_ib = pair;
      end else if (sh.sparse) begin
        cur_ob = pair / g.np;
        cur_ib = 2 * (pair % g.np);
      end else begin
        cur_ob = pair / g.ib;
        cur_ib = pair % g.ib;
      end
      cur_tap = (sh.mode == MODE_WINO4 || g.s2w) ? cur_kreq.round : cur_kreq.tap;
      if (g.s2w && (cur_kreq.tap != 0 || st.round != cur_kreq.round))
        fail("stride-2 phase of the step and its weight set differ, or a tap is set");
      if (st.stride2 != sh.s2 || cur_kreq.stride2 != sh.s2 || cur_kreq.mode != mode_e'(sh.mode))
        fail("step or request mode");
      if (acc[st.buffer].ob < 0) acc[st.buffer].ob = cur_ob;
      if (acc[st.buffer].ob != cur_ob) fail("output block changes inside an accumulation");
      if (cur_ob != acc[st.buffer].job.out_plane + (runs_stream(
              sh
          ) ? 0 : (cur_ob / sh.blocks) * sh.blocks))
        fail("job plane does not match the weights");

      // Inputs: plane of the IN region the step reads
      h = -1;
      for (int k = 0; k < 2; k++) begin
        if (in_load[k].desc_idx == layer && st.plane_base >= in_load[k].sp.base &&
            (st.plane_base - in_load[k].sp.base) % in_load[k].sp.plane_pitch == 0 &&
            (st.plane_base - in_load[k].sp.base) / in_load[k].sp.plane_pitch < in_load[k].planes)
          h = k;
      end
      if (h < 0) begin
        fail("step plane outside both IN regions");
        return;
      end
      if (slot_state[h?SLOT_IN1 : SLOT_IN0] != SLOT_USER)
        fail("compute reads an IN slot it does not own");
      il = in_load[h];
      plane = (st.plane_base - il.sp.base) / il.sp.plane_pitch;
      cb = int'((il.ext_addr - desc_tab[layer].in_addr) / desc_tab[layer].in_plane_pitch) + plane;
      if (cb != cur_ib)
        fail($sformatf("input block %0d read with weights of block %0d", cb, cur_ib));
      if (st.lane_mask != lanes_of(sh, cb)) fail("lane mask");

      // Second block of a sparse pair: the next plane of the same region, no lanes past IB
      if (sh.sparse) begin
        if (!st.sparse || !cur_kreq.sparse) fail("sparse layer with a dense step or request");
        if (st.pair_base != 16'(st.plane_base + il.sp.plane_pitch)) fail("pair plane address");
        if (st.pair_mask != lanes_of(sh, cb + 1)) fail("pair lane mask");
        if (cb + 1 < g.ib && plane + 1 >= il.planes) fail("pair plane outside the IN region");
        if (cur_kreq.tap != 0 || cur_kreq.round != 0 || st.round != 0)
          fail("sparse request or step with a tap or round");
      end else if (st.sparse || st.pair_base != 0 || st.pair_mask != 0 || cur_kreq.sparse ||
                   cur_kreq.pair_mask != 0) begin
        fail("dense step or request with sparse fields");
      end

      // Tile origin from the window position
      img_x = int'(il.x0) + int'(st.ix);
      img_y = int'(il.y0) + int'(st.iy);
      if (g.direct) begin
        kx = (sh.mode == MODE_DIRECT || sh.mode == MODE_DW) ? cur_tap % 3 : 0;
        ky = (sh.mode == MODE_DIRECT || sh.mode == MODE_DW) ? cur_tap / 3 : 0;
        if ((img_x + g.p - kx) % g.s != 0 || (img_y + g.p - ky) % g.s != 0)
          fail("window off the stride");
        x = (img_x + g.p - kx) / g.s;
        y = (img_y + g.p - ky) / g.s;
      end else if (g.s2w) begin
        // Input origin 6 * tile, output origin 3 * tile
        if ((img_x + g.p) % 6 != 0 || (img_y + g.p) % 6 != 0)
          fail("stride-2 phase tile off its 6-pixel grid");
        x = (img_x + g.p) / 2;
        y = (img_y + g.p) / 2;
      end else begin
        x = img_x + g.p;
        y = img_y + g.p;
      end
      if (x % g.tw != 0 || y % g.th != 0 || x >= g.tc * g.tw || y >= g.tr * g.th || y < 0)
        fail($sformatf("tile origin (%0d, %0d) off the tile grid", x, y));
      if (sh.pool && g.direct && cur_pass_tiles % 2 == 1 && (x != prev_x || y != prev_y + 1 || prev_y % 2 != 0))
        fail("pooling pair out of order");
      prev_x = x;
      prev_y = y;
      tile   = $sformatf("%0d/%0d", y, x);
      begin
        exp_step_t got;
        got.idx = layer;
        got.ob  = cur_ob;
        got.ib  = cur_ib;
        got.ib2 = (sh.sparse && st.pair_mask != 0) ? cb + 1 : -1;
        got.tap = cur_tap;
        got.x   = x;
        got.y   = y;
        got.ox  = int'(st.ox);
        got.oy  = int'(st.oy);
        got.row = int'(st.row);
        got.add = int'(st.add);
        expect_step(got);
      end
      begin
        int reach_x, reach_y;
        reach_x = g.direct ? 15 * g.s : (g.s2w ? 6 : (sh.mode == MODE_WINO2 ? 3 : 5));
        reach_y = g.direct ? 0 : (g.s2w ? 6 : (sh.mode == MODE_WINO2 ? 3 : 5));
        if (int'(st.ix) + reach_x >= int'(il.cols) || int'(st.iy) + reach_y >= int'(il.rows))
          fail("window reaches past the loaded band");
      end
      if (cur_pass_tiles == 0) begin
        if (cur_kreq.sum_clear != (acc[st.buffer].passes.size() == 0)) fail("sum_clear mark");
        if (cur_kreq.sum_last != (acc[st.buffer].passes.size() == passes_of(sh) - 1))
          fail("sum_last mark");
        if (cur_kreq.in_mask != st.lane_mask) fail("kernel request input mask");
        if (cur_kreq.pair_mask != st.pair_mask) fail("kernel request pair mask");
        if (longint'(cur_kreq.word) * 32 + g.pair_bytes > longint'(wgt_load[cur_kreq.half].lin_words) * 32)
          fail("pass reads past its weight load");
      end

      // Rows, write or add
      if (acc[st.buffer].job.tile_cols != min2(g.stc, g.tc - (x / g.tw) / g.stc * g.stc))
        fail("job tile columns are not those of the tile's strip");
      if (acc[st.buffer].tile_row.exists(tile)) begin
        if (acc[st.buffer].tile_row[tile] != st.row % 16 + (sh.mode == MODE_WINO4 ? 0 : st.row - st.row % 16))
          fail("tile moved to another accumulator row");
      end else begin
        acc[st.buffer].tile_row[tile] = (sh.mode == MODE_WINO4) ? st.row % 16 : st.row;
        acc[st.buffer].tiles.push_back(tile);
      end
      if (sh.mode == MODE_WINO4 && st.row / 16 != cur_tap) fail("F(4x4) row outside its round");
      if (st.add != acc[st.buffer].rows_written.exists(st.row)) fail("write or add mark");
      acc[st.buffer].rows_written[st.row] = 1;
      if (acc[st.buffer].row_step.exists(
              st.row
          ) && step_no - acc[st.buffer].row_step[st.row] < ACC_RMW_LAT)
        fail("accumulator row updated again too soon");
      acc[st.buffer].row_step[st.row] = step_no;
      cur_pass_tiles++;

      // Pass bookkeeping at its last tile
      if (cur_pass_tiles == acc[st.buffer].job.tiles) begin
        string pk;
        pk = $sformatf("%0d/%0d", cur_ib, cur_tap);
        if (acc[st.buffer].passes.exists(pk)) fail("pass repeated");
        acc[st.buffer].passes[pk] = 1;
      end
      if (st.acc_last) finish_acc(st.buffer, sh, g);
    end
  endtask

  // Load boxes against the specification
  task automatic check_load(input dma_task_t t);
    shape_t sh;
    geo_t g;
    desc_t d;
    int half;
    sh = shape_of[t.desc_idx];
    g  = geo_of(sh);
    d  = desc_tab[t.desc_idx];
    if (t.fp16 != sh.fp16) fail("load format");
    unique case (t.kind)
      TASK_LOAD_WGT: begin
        half = (t.slot == SLOT_WGT1);
        if ((t.ext_addr - WGT_ADDR) % g.pair_bytes != 0) fail("weight load off a pair block");
        if ((t.lin_words * 32) % g.pair_bytes != 0) fail("weight load size");
        if (t.lin_dst != (half << (WBUF_AW - 1))) fail("weight load destination");
        if (t.lin_words > WBUF_HALF_WORDS) fail("weight load past its half");
      end
      TASK_LOAD_PAR: begin
        half = (t.slot == SLOT_PAR1);
        if ((t.ext_addr - PAR_ADDR) % 128 != 0) fail("parameter load off an output block");
        if (t.lin_words % 4 != 0 || t.lin_words == 0) fail("parameter load size");
        if (t.lin_dst[PBUF_AW-1:0] != (half << (PBUF_AW - 1))) fail("parameter load destination");
      end
      default: begin
        if (t.slot == SLOT_IN0 || t.slot == SLOT_IN1) begin
          half = (t.slot == SLOT_IN1);
          if (t.img_w != g.ew || t.img_h != g.eh)
            fail($sformatf(
                 "input image size %0dx%0d, expected %0dx%0d", t.img_w, t.img_h, g.ew, g.eh));
          if (!sh.fp16 && t.pad_value[7:0] != d.post.zp_in) fail("input padding value");
          if (t.spad_ext != sh.src_spad) fail("input source flag");
          if (t.sp.base != d.in_base[half] || t.sp.row_pitch != d.in_rp ||
              t.sp.plane_pitch != d.in_pp)
            fail("input region");
          if ((int'(t.y0) + g.p) % (g.s * g.th) != 0) fail("input rows off the tile grid");
          if (int'(t.rows) < g.k || (int'(t.rows) - g.k) % (g.s * g.th) != g.s * g.th - g.s)
            fail("input row count");
          if ((!runs_stream(
                  sh
              ) || keeps_input(
                  sh, d
              )) && (int'(t.y0) + g.p) % (g.s * g.th * sh.band_rows) != 0)
            fail("input band start");
          if ((!runs_stream(
                  sh
              ) || keeps_input(
                  sh, d
              )) && sh.mode != MODE_DW && (t.planes != g.ib || t.ext_addr != d.in_addr))
            fail("input band planes");
          if (runs_stream(sh) && !keeps_input(sh, d) && t.planes > sh.blocks)
            fail("input chunk planes");
          if ((t.ext_addr - d.in_addr) % d.in_plane_pitch != 0) fail("input load off a plane");
          in_loads[t.desc_idx]++;
          in_blocks[t.desc_idx] += longint'(t.planes) * t.rows * t.cols;
        end else begin
          half = (t.slot == SLOT_RES1);
          if (t.img_w != g.out_w || t.img_h != g.out_h) fail("residual image size");
          if (t.y0 % (g.th * sh.band_rows) != 0) fail("residual band start");
          if (t.sp.base != d.res_base[half]) fail("residual region");
          if ((t.ext_addr - d.res_addr) % d.res_plane_pitch != 0) fail("residual load off a plane");
        end
      end
    endcase
  endtask

  // Drain job of an accumulation
  task automatic check_job(input job_t j, input int ob, input shape_t sh, input geo_t g);
    desc_t d;
    logic [7:0] mask;
    d = desc_tab[j.desc_idx];
    mask = (ob == g.ob - 1 && sh.out_c % 8 != 0) ? 8'((1 << (sh.out_c % 8)) - 1) : 8'hFF;
    if (j.out_mask != mask) fail("job output mask");
    if (j.mode != mode_e'(sh.mode) || j.stride2 != sh.s2 || j.sparse != sh.sparse) fail("job mode");
    if (j.pool_pairs != (sh.pool != 0 && g.direct)) fail("job pooling pairs");
    if (j.out_region.base != d.out_base[j.out_half] || j.out_region.row_pitch != d.out_rp)
      fail("job output region");
    if (par_load[j.par_half].ext_addr + j.par_word * 32 != PAR_ADDR + ob * 128 ||
        j.par_word + 4 > par_load[j.par_half].lin_words)
      fail("job parameter records");
    if (sh.res && (res_load[j.res_half].ext_addr - RES_ADDR) / d.res_plane_pitch + j.res_plane != ob)
      fail("job residual plane");
  endtask

  // Accumulation complete: its passes and its tiles
  task automatic finish_acc(input logic b, input shape_t sh, input geo_t g);
    int want;
    want = passes_of(sh);
    check_job(acc[b].job, acc[b].ob, sh, g);
    if (acc[b].passes.size() != want)
      fail($sformatf("accumulation has %0d passes, expected %0d", acc[b].passes.size(), want));
    if (acc[b].tiles.size() != acc[b].job.tiles) fail("job tile count");
    foreach (acc[b].tiles[n]) begin
      string key;
      key = $sformatf("%0d/%0d/%s", acc[b].layer, acc[b].ob, acc[b].tiles[n]);
      if (tile_hits.exists(key)) tile_hits[key]++;
      else tile_hits[key] = 1;
    end
  endtask

  // Nothing new of a dropped descriptor after the drop, beyond its open accumulation
  always @(posedge clk) begin
    if (rst_n && (drop_valid || abort) && cycle > drop_cycle + 1) begin
      if (store_valid && store_ready && (abort || store.desc_idx >= drop_idx))
        fail("store of a dropped descriptor");
      if (load_valid && load_ready && (abort || load.desc_idx >= drop_idx)) issued_after_drop++;
    end
  end

  // Tiler held by a full compute queue
  longint task_wait_cycles;
  always @(posedge clk) begin
    if (rst_n && (dut.u_tiler.state_r == pnp_seq_pkg::T_STASK) && !dut.u_tiler.i_task_ready)
      task_wait_cycles++;
  end

  // Stall cycles as the device counts them
  longint stall_load_cycles;
  longint stall_store_cycles;
  always @(posedge clk) begin
    if (rst_n && stall_load) stall_load_cycles++;
    if (rst_n && stall_store) stall_store_cycles++;
  end

  // Completion order
  always @(posedge clk) begin
    if (rst_n && inval_valid && inval_idx < 100)
      fail($sformatf("descriptor %0d rejected by check %0d", inval_idx, inval_code));
    if (rst_n && desc_done_valid) begin
      done_order.push_back(desc_done_idx);
      done_cycle[desc_done_idx] = cycle;
      done_count++;
    end
  end

  // Every output pixel stored once and every tile computed once per output block
  task automatic check_layer(input int idx);
    shape_t sh;
    geo_t   g;
    int w, h, missing, extra;
    sh = shape_of[idx];
    g = geo_of(sh);
    w = sh.pool ? g.pw : g.out_w;
    h = sh.pool ? g.ph : g.out_h;
    missing = 0;
    extra = 0;
    for (int cb = 0; cb < g.ob; cb++) begin
      for (int y = 0; y < h; y++) begin
        for (int x = 0; x < w; x++) begin
          string key;
          key = $sformatf("%0d/%0d/%0d/%0d", idx, cb, y, x);
          if (!store_hits.exists(key)) missing++;
          else if (store_hits[key] != 1) extra++;
        end
      end
      for (int tr = 0; tr < g.tr; tr++) begin
        for (int tc = 0; tc < g.tc_run; tc++) begin
          string key;
          key = $sformatf("%0d/%0d/%0d/%0d", idx, cb, tr * g.th, tc * g.tw);
          if (!tile_hits.exists(key)) missing++;
          else if (tile_hits[key] != 1) extra++;
        end
      end
    end
    if (!last_stores.exists(idx)) fail("layer without a last store");
    if (missing + extra != 0)
      fail($sformatf("layer %0d: %0d pixels or tiles missing, %0d repeated", idx, missing, extra));
    $display("layer %0d checked: mode %0d, %0dx%0d, %0d to %0d channels, %0d tiles", idx, sh.mode,
             g.out_w, g.out_h, sh.in_c, sh.out_c, g.tc * g.tr * g.ob);
    $display("layer %0d: stream %0d, kept input %0d, %0d input loads of %0d pixel blocks", idx,
             runs_stream(sh), keeps_input(sh, desc_tab[idx]), in_loads[idx], in_blocks[idx]);
    if (model_on && exp_in_loads.exists(idx) && in_loads[idx] != exp_in_loads[idx])
      fail($sformatf(
           "layer %0d: %0d input loads, the model gives %0d", idx, in_loads[idx], exp_in_loads[idx]
           ));
  endtask

  function automatic shape_t mk(input int mode, input int in_w, input int in_h, input int in_c,
                                input int out_c, input int pad, input int s2, input int band_rows,
                                input int blocks);
    shape_t sh;
    sh = '{default: 0};
    sh.mode = mode;
    sh.in_w = in_w;
    sh.in_h = in_h;
    sh.in_c = in_c;
    sh.out_c = out_c;
    sh.pad = pad;
    sh.s2 = s2;
    sh.band_rows = band_rows;
    sh.blocks = blocks;
    return sh;
  endfunction

  // Record a layer's shape and descriptor
  function automatic void place(input int idx, input shape_t sh, input int start);
    shape_of[idx] = sh;
    desc_tab[idx] = desc_of(sh, start);
  endfunction

  // Copy a shape with pooling or in the streaming order
  function automatic shape_t pooled(input shape_t sh, input int pool);
    sh.pool = pool;
    return sh;
  endfunction

  function automatic shape_t streamed(input shape_t sh);
    sh.stream = 1;
    return sh;
  endfunction

  // Hand one descriptor to the device
  task automatic send(input int idx, input desc_t d);
    @(negedge clk);
    desc = d;
    desc_idx = idx;
    desc_valid = 1'b1;
    while (!desc_ready) @(negedge clk);
    @(negedge clk);
    desc_valid = 1'b0;
  endtask

  // Wait for completed layers, then settle
  task automatic await_done(input int count, input int settle);
    while (done_count < count) @(posedge clk);
    repeat (settle) @(posedge clk);
  endtask

  // Wait until a layer completes last, then settle
  task automatic await_last(input int idx);
    while (!(done_order.size() != 0 && done_order[done_order.size()-1] == idx)) @(posedge clk);
    repeat (200) @(posedge clk);
  endtask

  // Check that a layer waited for an older one
  task automatic check_waited(input int reader, input int writer, input string what,
                              input string older);
    if (first_load_cycle[reader] <= done_cycle[writer])
      fail($sformatf("%s started before the %s finished", what, older));
    else
      $display(
          "%s waited: first load at %0d, %s done at %0d",
          what,
          first_load_cycle[reader],
          older,
          done_cycle[writer]
      );
  endtask

  task automatic run_layers(input shape_t list[$]);
    int base;
    base = done_count;
    foreach (list[n]) begin
      int idx;
      idx = base + n;
      shape_of[idx] = list[n];
      desc_tab[idx] = desc_of(list[n], list[n].region_start);
      model_layer(idx);
      $display("sending layer %0d", idx);
      send(idx, desc_tab[idx]);
    end
    await_done(base + list.size(), 200);
    foreach (list[n]) begin
      check_layer(base + n);
      if (done_order[base+n] != base + n) fail("descriptors completed out of order");
    end
    if (!idle) fail("not idle after the last layer");
    model_drained();
    $display("stall cycles: %0d waiting for loads, %0d for an output slot or buffer",
             stall_load_cycles, stall_store_cycles);
    $display("tiler cycles waiting for the compute queue: %0d", task_wait_cycles);
    if (stall_load_cycles == 0) fail("load stall never rose");
  endtask

  // Layer shapes of the shape test
  task automatic test_shapes();
    shape_t l  [$];
    shape_t sh;
    l.push_back(mk(MODE_DIRECT, 20, 9, 13, 16, 1, 0, 2, 2));
    l.push_back(mk(MODE_DIRECT, 33, 17, 3, 8, 1, 1, 3, 1));
    l.push_back(mk(MODE_DW, 18, 6, 16, 16, 1, 0, 2, 1));
    l.push_back(mk(MODE_DW, 21, 7, 24, 24, 1, 1, 1, 2));
    l.push_back(mk(MODE_CONV1, 40, 3, 24, 20, 0, 0, 2, 2));
    l.push_back(mk(MODE_CONV1, 13, 7, 8, 8, 0, 1, 2, 1));
    l.push_back(mk(MODE_MATMUL, 70, 1, 16, 8, 0, 0, 1, 1));
    l.push_back(mk(MODE_DIRECT, 1, 1, 5, 3, 1, 0, 1, 1));
    l.push_back(mk(MODE_CONV1, 1, 9, 8, 16, 0, 0, 4, 2));
    l.push_back(mk(MODE_WINO2, 14, 14, 8, 16, 1, 0, 2, 2));
    l.push_back(mk(MODE_WINO2, 7, 5, 13, 8, 0, 0, 1, 1));
    l.push_back(mk(MODE_DIRECT, 1100, 2, 8, 8, 1, 0, 1, 1));
    l.push_back(mk(MODE_WINO2, 140, 3, 8, 8, 1, 0, 1, 1));
    l.push_back(mk(MODE_CONV1, 20, 7, 8, 40, 0, 0, 2, 2));
    sh = mk(MODE_WINO4, 18, 10, 8, 8, 1, 0, 1, 1);
    sh.fp16 = 1;
    l.push_back(sh);
    sh = mk(MODE_DIRECT, 10, 4, 8, 16, 1, 0, 2, 2);
    sh.res = 1;
    l.push_back(sh);
    run_layers(l);
    if (stall_store_cycles == 0) fail("store stall never rose");
  endtask

  // Pooling, with odd tile counts per row
  task automatic test_pool();
    shape_t l[$];
    l.push_back(pooled(mk(MODE_WINO2, 14, 14, 8, 8, 1, 0, 2, 1), 1));
    l.push_back(pooled(mk(MODE_WINO2, 10, 9, 8, 8, 1, 0, 3, 1), 2));
    l.push_back(pooled(mk(MODE_WINO2, 26, 6, 8, 16, 1, 0, 1, 2), 1));
    l.push_back(pooled(mk(MODE_DIRECT, 70, 5, 8, 8, 1, 0, 2, 1), 1));
    l.push_back(pooled(mk(MODE_DIRECT, 208, 6, 8, 8, 1, 0, 4, 1), 2));
    l.push_back(pooled(mk(MODE_DIRECT, 530, 4, 8, 8, 1, 0, 2, 1), 1));
    l.push_back(pooled(mk(MODE_CONV1, 112, 7, 8, 8, 0, 0, 2, 1), 1));
    run_layers(l);
  endtask

  // Streaming order: three chunks, two output blocks
  task automatic test_stream();
    shape_t l  [$];
    shape_t sh;
    l.push_back(streamed(mk(MODE_DIRECT, 12, 5, 40, 16, 1, 0, 2, 2)));
    l.push_back(streamed(mk(MODE_WINO2, 9, 9, 24, 16, 1, 0, 2, 1)));
    sh = streamed(mk(MODE_CONV1, 30, 4, 20, 24, 0, 0, 1, 2));
    sh.res = 1;
    l.push_back(sh);
    l.push_back(streamed(mk(MODE_DW, 12, 4, 16, 16, 1, 0, 2, 2)));
    run_layers(l);
  endtask

  // Streaming order with KEEP: balanced chunks, bands, residual, strips, FP16
  task automatic test_keep();
    shape_t l  [$];
    shape_t sh;
    sh = mk(MODE_DIRECT, 12, 5, 40, 16, 1, 0, 2, 2);
    sh.stream = 1;
    sh.in_room = 1;
    l.push_back(sh);
    sh = mk(MODE_WINO2, 9, 9, 160, 24, 1, 0, 2, 8);
    sh.stream = 1;
    sh.in_room = 1;
    l.push_back(sh);
    sh = mk(MODE_CONV1, 30, 4, 20, 24, 0, 0, 1, 2);
    sh.stream = 1;
    sh.res = 1;
    sh.in_room = 1;
    l.push_back(sh);
    sh = fp_strip_shape();
    sh.in_room = 1;
    l.push_back(sh);
    sh = mk(MODE_DIRECT, 70, 3, 24, 8, 1, 1, 1, 5);
    sh.stream = 1;
    sh.pool = 1;
    sh.band_rows = 2;
    l.push_back(sh);
    foreach (l[n]) l[n].keep = 1;

    // KEEP clear and no room for IB planes: the input rows load with each chunk
    sh = mk(MODE_WINO2, 10, 6, 64, 16, 1, 0, 1, 3);
    sh.stream = 1;
    l.push_back(sh);
    foreach (l[n]) begin
      int code;
      code = keep_check(l[n], desc_of(l[n], 0));
      if ((code == 0) != (n < 5))
        fail($sformatf("layout %0d: IN regions with IB planes give check %0d", n, code));
    end
    run_layers(l);
  endtask

  // KEEP clear on layers whose input would fit: the input rows still load with each chunk
  task automatic test_keep_clear();
    shape_t l[$];
    shape_t sh;
    int base;

    // IB at most BLOCKS: one chunk per output block
    sh = mk(MODE_DIRECT, 12, 5, 24, 16, 1, 0, 2, 4);
    sh.stream = 1;
    l.push_back(sh);
    sh = mk(MODE_CONV1, 30, 4, 20, 24, 0, 0, 1, 3);
    sh.stream = 1;
    sh.res = 1;
    l.push_back(sh);

    // Room for IB planes, three chunks
    sh = mk(MODE_WINO2, 9, 9, 40, 16, 1, 0, 2, 2);
    sh.stream = 1;
    sh.in_room = 1;
    l.push_back(sh);
    sh = fp_strip_shape();
    sh.in_room = 1;
    sh.keep = 0;
    l.push_back(sh);

    // The first layer again with KEEP, for the load counts
    sh = l[0];
    sh.keep = 1;
    l.push_back(sh);
    foreach (l[n]) begin
      int code;
      code = keep_check(l[n], desc_of(l[n], 0));
      if (code != 0)
        fail($sformatf("layout %0d: IN regions with IB planes give check %0d", n, code));
    end
    base = done_count;
    run_layers(l);
    for (int n = 0; n < 4; n++)
      if (keeps_input(l[n], desc_tab[base+n])) fail($sformatf("layer %0d: kept input", base + n));
    if (in_loads[base] <= in_loads[base+4]) fail("KEEP clear loaded the input no more often");
    $display("KEEP clear: %0d input loads, KEEP set: %0d", in_loads[base], in_loads[base+4]);
  endtask

  // KEEP set where it has no effect: depthwise layers and the resident order
  task automatic test_keep_ignored();
    shape_t l  [$];
    shape_t sh;

    // Regions packed for BLOCKS planes end at the last word, so IB planes would not fit
    l.push_back(dw_at_top());
    sh = mk(MODE_DW, 14, 5, 24, 24, 1, 1, 1, 1);
    l.push_back(sh);
    sh = mk(MODE_DIRECT, 12, 5, 40, 16, 1, 0, 2, 2);
    l.push_back(sh);
    sh = mk(MODE_WINO2, 9, 9, 24, 16, 1, 0, 2, 1);
    sh.res = 1;
    sh.region_start = 65536 - region_words(sh);
    l.push_back(sh);
    foreach (l[n]) l[n].keep = 1;
    if (keep_check(l[0], desc_of(l[0], l[0].region_start)) == 0)
      fail("depthwise layout would also fit IB planes");
    run_layers(l);
    foreach (l[n]) if (in_loads[done_count-l.size()+n] == 0) fail("layer loaded no input");
  endtask

  // Send one descriptor that the checks must refuse with the given code
  task automatic expect_invalid(input int idx, input shape_t sh, input desc_t d, input int want,
                                input string what);
    longint t0;
    shape_of[idx] = sh;
    desc_tab[idx] = d;
    send(idx, d);
    t0 = cycle;
    while (!inval_valid && cycle < t0 + 2000) @(posedge clk);
    if (!inval_valid) fail($sformatf("%s: check %0d not reported", what, want));
    else if (inval_code != inval_e'(want) || inval_idx != idx)
      fail($sformatf("%s: check %0d reported as %0d", what, want, inval_code));
    else $display("%s: check %0d reported", what, want);
    @(posedge clk);
  endtask

  // Layouts at the edge of room for IB planes, and streaming descriptors the checks refuse
  task automatic test_keep_edge();
    shape_t l[$];
    shape_t bad[$];
    int want[$];
    shape_t sh;

    // IN1 with IB planes would run past the last word; KEEP clear
    sh = mk(MODE_WINO2, 8, 8, 40, 16, 1, 0, 2, 2);
    sh.stream = 1;
    sh.in_room = 1;
    sh.layout = 1;
    l.push_back(sh);

    // The plane pitch is too small for IB planes, with one plane per chunk; KEEP clear
    sh = mk(MODE_DIRECT, 12, 4, 24, 8, 1, 0, 1, 1);
    sh.stream = 1;
    sh.in_room = 1;
    sh.layout = 2;
    l.push_back(sh);

    // Room for IB planes, with one input block in each of 1,024 chunks
    sh = mk(MODE_CONV1, 4, 2, 8192, 8, 0, 0, 1, 1);
    sh.stream = 1;
    sh.in_room = 1;
    sh.keep = 1;
    l.push_back(sh);

    // Room for IB planes, a chunk of 255 blocks and one of 254
    sh = mk(MODE_CONV1, 3, 1, 4072, 8, 0, 0, 1, 255);
    sh.stream = 1;
    sh.in_room = 1;
    sh.keep = 1;
    l.push_back(sh);
    foreach (l[n]) begin
      int code;
      code = keep_check(l[n], desc_of(l[n], 0));
      if ((code == 0) != (n >= 2))
        fail($sformatf("layout %0d: IN regions with IB planes give check %0d", n, code));
    end
    run_layers(l);

    // The same layouts with KEEP set, a layer of one band among them, and IN regions packed
    // for min(BLOCKS, IB) planes
    sh = l[0];
    sh.keep = 1;
    bad.push_back(sh);
    want.push_back(INV_REGION_FIT);
    sh.in_h = 3;
    sh.band_rows = 4;
    bad.push_back(sh);
    want.push_back(INV_REGION_FIT);
    sh = l[1];
    sh.keep = 1;
    bad.push_back(sh);
    want.push_back(INV_PITCH);
    sh = mk(MODE_WINO2, 10, 6, 64, 16, 1, 0, 1, 3);
    sh.stream = 1;
    sh.keep = 1;
    bad.push_back(sh);
    want.push_back(INV_OVERLAP);
    foreach (bad[n]) begin
      desc_t d;
      int code;
      d = desc_of(bad[n], 0);
      code = keep_check(bad[n], d);
      if (geo_of(bad[n]).tr > bad[n].band_rows && n == 1) fail("layout is not one band");
      if (code != want[n])
        fail($sformatf("layout %0d: IN regions with IB planes give check %0d", n, code));
      expect_invalid(310 + n, bad[n], d, want[n], $sformatf("KEEP layout %0d", n));
    end

    // BLOCKS 0 in the streaming order fails check 9
    sh = mk(MODE_WINO2, 8, 4, 40, 8, 1, 0, 2, 0);
    sh.stream = 1;
    sh.in_room = 1;
    expect_invalid(300, sh, desc_of(sh, 0), INV_BLOCKS, "STREAM with 0 blocks");
    repeat (100) @(posedge clk);
    if (!idle) fail("not idle after the invalid descriptors");
  endtask

  // An error on a later chunk's weight load of a layer with KEEP: the failing descriptor is
  // dropped, the block clears, and the descriptor runs again from its first task
  task automatic test_keep_error();
    shape_t a, b;
    geo_t gb;
    int nth, seen;
    longint t0;
    a = mk(MODE_DIRECT, 20, 9, 13, 16, 1, 0, 1, 1);
    b = cut_layer();
    b.in_room = 1;
    b.keep = 1;
    place(0, a, 0);
    place(1, b, 20000);
    gb = geo_of(b);
    model_on = 0;
    send(0, desc_tab[0]);
    send(1, desc_tab[1]);

    // Fail the weight load of a chunk past the first, at a random place in the layer
    nth  = $urandom % 6;
    seen = 0;
    while (1) begin
      @(posedge clk);
      if (load_valid && load_ready && load.desc_idx == 1 && load.kind == TASK_LOAD_WGT &&
          ((load.ext_addr - WGT_ADDR) / gb.pair_bytes) % sets_per_ob(
              b
          ) != 0) begin
        if (seen == nth) break;
        seen++;
      end
    end
    repeat (2 + $urandom % 40) @(posedge clk);
    @(negedge clk);
    drop_cycle = cycle;
    drop_idx   = 1;
    drop_valid = 1'b1;
    $display("error on weight load %0d of a later chunk: drop of descriptor 1 at cycle %0d", nth,
             cycle);
    t0 = cycle;
    while (!all_quiet()) begin
      @(negedge clk);
      if (cycle > t0 + 100000) begin
        fail("no halt after the error");
        break;
      end
    end
    repeat (4) @(negedge clk);
    if (!idle) fail("idle dropped again with nothing to do");
    $display("halted %0d cycles later, %0d loads of the open accumulation", cycle - t0,
             issued_after_drop);
    if (issued_after_drop > 6) fail("failing descriptor kept loading");
    if (acc[0].valid || acc[1].valid) fail("an accumulation is still open at the halt");
    foreach (done_order[n]) if (done_order[n] != 0) fail("failing descriptor completed");
    if (done_order.size() != 1)
      fail($sformatf("older descriptor did not complete: %p", done_order));
    check_layer(0);

    // Clear, then check that nothing of the failing descriptor is left
    clear_block();
    if (dut.lq_valid || dut.sq_valid || dut.cq_valid || dut.tiler_busy)
      fail("queue or tiler busy after the clear");

    // Rerun the failing descriptor and check it task by task
    foreach (exp_task_q[k]) exp_task_q[k].delete();
    exp_step_q.delete();
    foreach (store_hits[key]) if (key.substr(0, 1) == "1/") store_hits.delete(key);
    foreach (tile_hits[key]) if (key.substr(0, 1) == "1/") tile_hits.delete(key);
    last_stores.delete(1);
    in_loads[1] = 0;
    in_blocks[1] = 0;
    model_on = 1;
    model_layer(1);
    send(1, desc_tab[1]);
    await_last(1);
    check_layer(1);
    if (done_order.size() != 2) fail($sformatf("completions %p", done_order));
    if (!idle) fail("not idle after the rerun");
    model_drained();
  endtask

  // A narrow deep F(2x2) layer with and without room for its input: loads compared.
  // With +wide it is the 7x7, 2,048-to-512 layer, chunks of 128 from BLOCKS 227.
  task automatic test_keep_deep();
    shape_t l[$];
    shape_t sh;
    int base;
    int wide;
    wide = $test$plusargs("wide");
    sh = wide ? mk(MODE_WINO2, 7, 7, 2048, 512, 1, 0, 4, 227) :
        mk(MODE_WINO2, 7, 7, 512, 64, 1, 0, 4, 45);
    sh.stream = 1;
    l.push_back(sh);
    sh.in_room = 1;
    sh.keep = 1;
    l.push_back(sh);
    base = done_count;
    run_layers(l);
    $display(
        "deep layer 7x7x%0d to %0d, two chunks of %0d: %0d input loads of %0d pixel blocks per chunk, %0d loads of %0d pixel blocks kept",
        sh.in_c, sh.out_c, sh.in_c / 16, in_loads[base], in_blocks[base], in_loads[base+1],
        in_blocks[base+1]);
    if (in_loads[base+1] != 1 || in_blocks[base+1] != sh.in_c / 8 * 10 * 10)
      fail("kept input loaded more than once");
  endtask

  // F(4x4): batches, output blocks, partial tiles, row segments and chunks
  task automatic test_wino4();
    shape_t l[$];
    shape_t sh;
    int dims[3][2] = '{'{9, 7}, '{10, 6}, '{11, 5}};
    sh = mk(MODE_WINO4, 40, 22, 16, 24, 1, 0, 2, 2);
    l.push_back(sh);
    foreach (dims[n]) begin
      sh = mk(MODE_WINO4, dims[n][0], dims[n][1], 13, 8, 1, 0, 1, 1);
      l.push_back(sh);
    end
    sh = mk(MODE_WINO4, 1, 1, 8, 8, 1, 0, 1, 1);
    l.push_back(sh);
    sh = mk(MODE_WINO4, 70, 9, 8, 16, 1, 0, 2, 1);
    l.push_back(sh);
    sh = mk(MODE_WINO4, 26, 10, 40, 16, 1, 0, 2, 2);
    sh.stream = 1;
    l.push_back(sh);
    sh = mk(MODE_WINO4, 36, 8, 8, 16, 0, 0, 1, 2);
    sh.stream = 1;
    sh.res = 1;
    sh.pool = 2;
    l.push_back(sh);
    sh = mk(MODE_WINO4, 30, 9, 16, 8, 1, 0, 2, 1);
    sh.res = 1;
    sh.pool = 1;
    l.push_back(sh);
    foreach (l[n]) l[n].fp16 = 1;

    // Regions that end exactly at the last scratchpad word
    l[l.size()-1].region_start = 65536 - region_words(l[l.size()-1]);
    run_layers(l);
    if (fp_steps == 0) fail("no FP16 step seen");
  endtask

  // Column strips in both loop orders, with partial last strips, pooling and residual
  task automatic test_strip();
    shape_t l  [$];
    shape_t sh;
    sh = mk(MODE_WINO2, 22, 12, 8, 16, 1, 0, 2, 1);
    sh.strip = 4;
    sh.pool = 1;
    sh.res = 1;
    l.push_back(sh);
    sh = mk(MODE_DIRECT, 70, 6, 20, 16, 1, 0, 2, 2);
    sh.strip = 2;
    sh.stream = 1;
    sh.res = 1;
    l.push_back(sh);
    sh = mk(MODE_WINO4, 70, 9, 8, 24, 1, 0, 1, 2);
    sh.fp16 = 1;
    sh.strip = 6;
    sh.pool = 2;
    l.push_back(sh);
    sh = mk(MODE_DIRECT, 33, 4, 8, 8, 1, 0, 2, 1);
    sh.strip = 2;
    sh.pool = 1;
    l.push_back(sh);
    sh = mk(MODE_WINO2, 9, 6, 8, 8, 1, 0, 1, 1);
    sh.strip = 4;
    sh.pool = 2;
    sh.res = 1;
    l.push_back(sh);
    sh = mk(MODE_WINO2, 140, 3, 8, 8, 1, 0, 1, 1);
    sh.strip = 40;
    l.push_back(sh);
    sh = mk(MODE_DIRECT, 40, 5, 8, 8, 1, 1, 2, 1);
    sh.strip = 2;
    l.push_back(sh);
    sh = mk(MODE_DW, 50, 4, 16, 16, 1, 0, 1, 1);
    sh.strip = 2;
    sh.res = 1;
    l.push_back(sh);
    sh = mk(MODE_CONV1, 100, 3, 16, 16, 0, 0, 2, 1);
    sh.strip = 4;
    sh.stream = 1;
    sh.blocks = 1;
    l.push_back(sh);
    sh = mk(MODE_WINO2, 20, 6, 8, 8, 1, 0, 2, 1);
    sh.strip = 200;
    l.push_back(sh);

    // Strips wider than a batch, cut into row segments
    sh = mk(MODE_WINO4, 100, 6, 8, 8, 1, 0, 1, 1);
    sh.fp16 = 1;
    sh.strip = 20;
    l.push_back(sh);
    sh = mk(MODE_DIRECT, 1100, 2, 8, 8, 1, 0, 1, 1);
    sh.strip = 66;
    l.push_back(sh);
    sh = mk(MODE_DIRECT, 640, 4, 8, 8, 1, 0, 2, 1);
    sh.strip = 34;
    sh.pool = 1;
    sh.res = 1;
    l.push_back(sh);

    // A wide FP16 F(4x4) layer that fits the scratchpad only with strips
    sh = mk(MODE_WINO4, 960, 4, 64, 64, 1, 0, 1, 1);
    sh.fp16 = 1;
    sh.strip = 16;
    l.push_back(sh);
    run_layers(l);
  endtask

  // FP16 steps in every mode keep their spacing
  task automatic test_fp16();
    shape_t l[$];
    l.push_back(mk(MODE_DIRECT, 20, 5, 13, 16, 1, 0, 2, 2));
    l.push_back(mk(MODE_DW, 18, 6, 16, 16, 1, 1, 2, 1));
    l.push_back(mk(MODE_CONV1, 40, 3, 24, 20, 0, 0, 2, 2));
    l.push_back(mk(MODE_MATMUL, 70, 1, 16, 8, 0, 0, 1, 1));
    l.push_back(mk(MODE_WINO2, 14, 14, 8, 16, 1, 0, 2, 2));
    l.push_back(mk(MODE_WINO4, 18, 10, 8, 8, 1, 0, 1, 1));
    l.push_back(streamed(mk(MODE_WINO2, 9, 9, 24, 16, 1, 0, 2, 1)));
    foreach (l[n]) l[n].fp16 = 1;
    run_layers(l);
    $display("%0d FP16 steps", fp_steps);
    if (fp_steps == 0) fail("no FP16 step seen");
  endtask

  // Layers of alternating formats back to back, without a fence. Each layer has two
  // weight groups, so the next layer's loads land while its second group computes.
  task automatic test_format();
    shape_t l  [$];
    shape_t sh;
    for (int n = 0; n < 7; n++) begin
      unique case (n % 3)
        0: sh = mk(MODE_DIRECT, 16, 8, 16, 16, 1, 0, 8, 1);
        1: sh = mk(MODE_WINO2, 16, 8, 32, 16, 1, 0, 4, 1);
        default: sh = mk(MODE_CONV1, 32, 4, 64, 16, 0, 0, 4, 1);
      endcase
      sh.fp16 = (n % 2 == 0);
      sh.region_start = n * 8000;
      l.push_back(sh);
    end
    sh = mk(MODE_WINO4, 10, 6, 8, 8, 1, 0, 1, 1);
    sh.fp16 = 1;
    sh.region_start = 7 * 8000;
    l.push_back(sh);
    run_layers(l);
    $display("format changes seen at the array: %0d to INT8, %0d to FP16", format_changes[0],
             format_changes[1]);
    if (format_changes[0] < 3 || format_changes[1] < 3) fail("too few format changes");
  endtask

  // One descriptor per check
  task automatic test_invalid();
    shape_t base_shape;
    desc_t d;
    int want;
    base_shape = mk(MODE_DIRECT, 8, 4, 8, 8, 1, 0, 2, 1);
    for (int n = 1; n <= 23; n++) begin
      shape_t sh;
      sh = base_shape;
      unique case (n)
        1: sh.mode = 6;
        2: sh.mode = MODE_WINO4;
        // STRIDE2 with matrix multiply, and below with FP16 F(4x4)
        3: begin
          sh.mode = MODE_MATMUL;
          sh.s2   = 1;
        end
        4: sh.mode = MODE_CONV1;
        5: sh.pool = 3;
        6: sh.in_w = 0;
        7: begin
          sh.mode  = MODE_DW;
          sh.out_c = 16;
        end
        8: sh.band_rows = 0;
        9: sh.blocks = 33;
        12: begin
          sh.in_c   = 1024;
          sh.blocks = 2;
          sh.out_c  = 16;
          sh.in_w   = 4;
          sh.in_h   = 1;
        end
        14: sh.strip = 3;
        // FP16 F(4x4) 960 wide with 64 channels needs column strips to fit
        15: begin
          sh = mk(MODE_WINO4, 960, 4, 64, 64, 1, 0, 1, 1);
          sh.fp16 = 1;
        end
        // FP16 F(4x4) regions ending one word past the scratchpad
        16: begin
          sh = mk(MODE_WINO4, 30, 9, 16, 8, 1, 0, 2, 1);
          sh.fp16 = 1;
          sh.res = 1;
          sh.region_start = 65536 - region_words(sh) + 1;
        end
        // FP16 3x3 group of 8 output blocks by 16 input blocks, twice the INT8 bytes
        17: begin
          sh = mk(MODE_DIRECT, 4, 1, 128, 64, 1, 0, 1, 8);
          sh.fp16 = 1;
        end
        18: begin
          sh = mk(MODE_WINO4, 18, 10, 8, 8, 1, 1, 1, 1);
          sh.fp16 = 1;
        end
        // Pooling with stride-2 F(2x2), max and average
        19: begin
          sh = mk(MODE_WINO2, 14, 14, 8, 8, 1, 1, 2, 1);
          sh.pool = 1;
        end
        20: begin
          sh = mk(MODE_WINO2, 9, 12, 8, 8, 0, 1, 1, 1);
          sh.pool = 2;
          sh.fp16 = 1;
        end
        // Stride-2 F(2x2) regions, sized from 6 * BAND_ROWS + 1 rows and 6 * ST + 1 columns,
        // ending one word past the scratchpad
        21: begin
          sh = mk(MODE_WINO2, 41, 20, 16, 16, 1, 1, 2, 1);
          sh.strip = 4;
          sh.res = 1;
          sh.region_start = 65536 - region_words(sh) + 1;
        end
        // Scratchpad source and destination tensors of 17 blocks whose plane pitch of
        // 2^30 bytes puts their last plane 2^34 bytes past the start
        22: begin
          sh.in_c = 136;
          sh.src_spad = 1;
          sh.spad_bytes = 32'hF_0000;
        end
        23: begin
          sh.out_c = 136;
          sh.dst_spad = 1;
          sh.spad_bytes = 32'hF_0000;
        end
        default: ;
      endcase
      d = desc_of(sh, sh.region_start);
      if (n == 22) d.in_plane_pitch = 32'h4000_0000;
      if (n == 23) d.out_plane_pitch = 32'h4000_0000;
      if (n == 10) d.in_base[0] = 16'hFFF0;
      if (n == 11) d.out_base[0] = d.in_base[1];
      if (n == 13) d.in_rp = 1;
      unique case (n)
        15, 16, 21, 22, 23: want = int'(INV_REGION_FIT);
        17: want = int'(INV_GROUP_FIT);
        18: want = int'(INV_STRIDE_MODE);
        19, 20: want = int'(INV_POOL);
        default: want = n;
      endcase
      expect_invalid(100 + n, sh, d, want, $sformatf("case %0d", n));
    end
    repeat (100) @(posedge clk);
    if (first_load_cycle.size() != 0) fail("invalid descriptor issued a load");
    if (!idle) fail("not idle after invalid descriptors");
  endtask

  // The oldest layer completes while a new layer scans the layers in flight. The new
  // layer overlaps only the middle one, so it must wait for that one to finish.
  task automatic test_cross_race();
    for (int delay = 0; delay < 10; delay++) begin
      shape_t sh[3];
      int base;
      base = done_count;
      sh[0] = mk(MODE_CONV1, 16, 2, 8, 8, 0, 0, 1, 1);
      sh[1] = mk(MODE_CONV1, 18, 3, 8, 16, 0, 0, 1, 2);
      sh[2] = mk(MODE_CONV1, 16, 2, 16, 8, 0, 0, 1, 1);
      desc_tab[base] = desc_of(sh[0], 0);
      desc_tab[base+1] = desc_of(sh[1], 30000);
      desc_tab[base+2] = desc_of(sh[2], 30000);
      for (int n = 0; n < 3; n++) begin
        shape_of[base+n] = sh[n];
        model_layer(base + n);
      end

      // Hold the oldest layer's completion until the new layer's checks near their end
      hold_done_idx = base;
      send(base, desc_tab[base]);
      send(base + 1, desc_tab[base+1]);
      while (!(write_q.size() != 0 && write_q[0].last && write_q[0].idx == base)) @(posedge clk);
      send(base + 2, desc_tab[base+2]);
      while (dut.u_check.state_r.name() != "CK_EXT") @(posedge clk);
      repeat (delay) @(posedge clk);
      hold_done_idx = -1;

      await_done(base + 3, 50);
      for (int n = 0; n < 3; n++) check_layer(base + n);
      check_waited(base + 2, base + 1, $sformatf("delay %0d: overlapping layer", delay),
                   "middle layer");
    end
    if (!idle) fail("not idle after the last layer");
    model_drained();
  endtask

  // Depthwise streaming layer whose regions end at the last word
  function automatic shape_t dw_at_top();
    shape_t sh;
    sh = mk(MODE_DW, 20, 6, 40, 40, 1, 0, 2, 2);
    sh.stream = 1;
    sh.res = 1;
    sh.region_start = 65536 - region_words(sh);
    return sh;
  endfunction

  // Depthwise layers with STREAM set: the resident order and its fit checks
  task automatic test_dw_stream();
    shape_t l  [$];
    shape_t sh;

    sh = dw_at_top();
    if (order_words(sh, 1) <= region_words(sh)) fail("the two orders take the same words");
    l.push_back(sh);
    sh = mk(MODE_DW, 14, 5, 24, 24, 1, 1, 1, 1);
    sh.stream = 1;
    l.push_back(sh);
    sh = mk(MODE_DW, 30, 3, 16, 16, 1, 0, 1, 2);
    sh.stream = 1;
    sh.fp16 = 1;
    l.push_back(sh);
    run_layers(l);

    // More than 32 blocks fails check 9, as in the resident order
    sh = mk(MODE_DW, 8, 4, 8, 8, 1, 0, 2, 33);
    sh.stream = 1;
    expect_invalid(200, sh, desc_of(sh, 0), INV_BLOCKS, "depthwise STREAM with 33 blocks");
    repeat (100) @(posedge clk);
    if (!idle) fail("not idle after the invalid descriptor");
  endtask

  // Back to back layers: the second reads the first one's output region
  task automatic test_cross();
    shape_t a, b, c;
    desc_t da, db, dc;
    a = mk(MODE_DIRECT, 20, 8, 8, 16, 1, 0, 2, 2);
    b = mk(MODE_CONV1, 20, 8, 16, 8, 0, 0, 2, 1);
    c = mk(MODE_CONV1, 20, 8, 16, 8, 0, 0, 2, 1);
    da = desc_of(a, 0);
    db = desc_of(b, int'(da.out_base[0]));
    dc = desc_of(c, 30000);
    shape_of[0] = a;
    shape_of[1] = b;
    shape_of[2] = c;
    desc_tab[0] = da;
    desc_tab[1] = db;
    desc_tab[2] = dc;
    for (int n = 0; n < 3; n++) model_layer(n);
    send(0, da);
    send(1, db);
    send(2, dc);
    await_done(3, 200);
    for (int n = 0; n < 3; n++) check_layer(n);
    check_waited(1, 0, "overlapping layer", "older layer");
    if (done_order[0] != 0 || done_order[1] != 1 || done_order[2] != 2) fail("completion order");
    if (!idle) fail("not idle after the last layer");
    model_drained();
  endtask

  // A layer that reads the previous layer's output tensor from the scratchpad
  task automatic test_spad();
    shape_t a, b;
    a = mk(MODE_CONV1, 16, 4, 8, 16, 0, 0, 2, 2);
    a.dst_spad = 1;
    a.spad_bytes = 32'h8_0000;
    b = mk(MODE_DIRECT, 16, 4, 16, 8, 1, 0, 2, 1);
    b.src_spad = 1;
    b.spad_bytes = 32'h8_0000;
    place(0, a, 0);
    place(1, b, 10000);
    model_layer(0);
    model_layer(1);
    send(0, desc_tab[0]);
    send(1, desc_tab[1]);
    await_done(2, 200);
    check_layer(0);
    check_layer(1);
    check_waited(1, 0, "resident tensor reader", "writer");
    if (!idle) fail("not idle after the last layer");
    model_drained();
  endtask

  // Words the six regions of a shape take, packed as desc_of packs them
  function automatic int region_words(input shape_t sh);
    return order_words(sh, runs_stream(sh));
  endfunction

  // The same in a given loop order
  function automatic int order_words(input shape_t sh, input int stream);
    geo_t g;
    int in_planes, ro_planes, rows, total;
    g = geo_of(sh);
    in_planes = in_planes_of(sh, stream);
    ro_planes = (stream != 0) ? g.ob : sh.blocks;
    rows = sh.band_rows * g.th;
    total = 2 * in_planes * words_of(g.band_in_cols, sh.fp16) * g.band_in_rows;
    if (sh.res) total += 2 * ro_planes * words_of(g.stc * g.tw, sh.fp16) * rows;
    total += 2 * ro_planes * words_of(
        sh.pool ? g.stc * g.tw / 2 : g.stc * g.tw, sh.fp16
    ) * (sh.pool ? rows / 2 : rows);
    return total;
  endfunction

  // Random legal shape, small enough for the scratchpad
  function automatic shape_t random_shape();
    shape_t sh;
    geo_t g;
    int words;
    do begin
      sh = '{default: 0};
      sh.mode = $urandom % 6;
      if (random_sparse && ($urandom % 2 == 0)) sh.mode = MODE_WINO2;
      sh.fp16 = (sh.mode == MODE_WINO4) ? 1 : (($urandom % 4) == 0);
      sh.s2 = (sh.mode == MODE_DIRECT || sh.mode == MODE_DW || sh.mode == MODE_CONV1) ?
          ($urandom % 3 == 0) : 0;
      if (random_s2 && sh.mode == MODE_WINO2) sh.s2 = ($urandom % 3 != 0);
      sh.pad = (sh.mode == MODE_CONV1 || sh.mode == MODE_MATMUL) ? 0 : ($urandom % 4 != 0);
      sh.in_w = 1 + $urandom % (($urandom % 5 == 0) ? 300 : 40);
      sh.in_h = (sh.mode == MODE_MATMUL) ? 1 : 1 + $urandom % 14;
      sh.in_c = 1 + $urandom % 40;
      sh.out_c = (sh.mode == MODE_DW) ? sh.in_c : 1 + $urandom % 40;
      sh.res = ($urandom % 4 == 0);
      sh.stream = ($urandom % 3 == 0);
      sh.in_room = sh.stream && ($urandom % 2 == 0);
      sh.keep = ($urandom % 2 == 0);
      sh.blocks = 1 + $urandom % 4;
      g = geo_of(sh);

      // Sparse streaming chunks hold whole pairs
      if (random_sparse && sh.mode == MODE_WINO2 && !sh.fp16 && !sh.s2 && ($urandom % 4 != 0))
        sh.sparse = 1;
      if (sh.sparse && sh.stream && sh.blocks % 2 == 1 && sh.blocks < g.ib) sh.blocks++;

      // KEEP in a streaming layer needs room for IB planes
      if (sh.keep && runs_stream(sh)) sh.in_room = 1;
      sh.pool = (g.out_w >= 2 && g.out_h >= 2 && $urandom % 3 == 0) ? 1 + $urandom % 2 : 0;
      if (g.s2w) sh.pool = 0;
      sh.band_rows = 1 + $urandom % 4;
      if (sh.pool != 0 && g.direct && sh.band_rows % 2 == 1) sh.band_rows++;
      sh.strip = ($urandom % 3 == 0) ? 2 * (1 + $urandom % 5) : 0;
      g = geo_of(sh);
      words = region_words(sh);
    end while (sh.in_w + 2 * sh.pad < g.k || sh.in_h + 2 * sh.pad < g.k || words >= 60000);

    // Half of the small layers go to the upper half, so neighbours may run side by side
    if (words < 32000 && ($urandom % 2) == 1) sh.region_start = 32768;
    return sh;
  endfunction

  task automatic test_random();
    shape_t l[$];
    for (int n = 0; n < 24; n++) begin
      shape_t sh;
      sh = random_shape();
      $display(
          "random layer %0d: mode %0d fp16 %0d stride %0d pad %0d pool %0d res %0d stream %0d keep %0d sparse %0d, %0dx%0d, %0d to %0d, band %0d, blocks %0d, strip %0d",
          n, sh.mode, sh.fp16, sh.s2 + 1, sh.pad, sh.pool, sh.res, sh.stream, sh.keep, sh.sparse,
          sh.in_w, sh.in_h, sh.in_c, sh.out_c, sh.band_rows, sh.blocks, sh.strip);
      l.push_back(sh);
    end
    run_layers(l);
  endtask

  // Stride-2 F(2x2): partial tiles, the effective image, row segments, both loop orders,
  // chunks, KEEP, strips, residual, FP16 and passes shorter than the read-modify-write
  task automatic test_wino_s2();
    shape_t l  [$];
    shape_t sh;
    l.push_back(mk(MODE_WINO2, 20, 14, 13, 16, 1, 1, 2, 2));
    l.push_back(mk(MODE_WINO2, 4, 4, 8, 8, 0, 1, 1, 1));
    l.push_back(mk(MODE_WINO2, 14, 10, 8, 8, 0, 1, 1, 1));
    l.push_back(mk(MODE_WINO2, 15, 9, 8, 8, 1, 1, 2, 1));
    l.push_back(mk(MODE_WINO2, 16, 16, 8, 8, 1, 1, 1, 1));
    l.push_back(mk(MODE_WINO2, 1, 1, 3, 8, 1, 1, 1, 1));
    l.push_back(mk(MODE_WINO2, 6, 6, 16, 8, 0, 1, 1, 1));
    l.push_back(mk(MODE_WINO2, 12, 12, 16, 24, 1, 1, 1, 2));

    // More than 64 tiles in a row: segments of 64 and 6
    l.push_back(mk(MODE_WINO2, 420, 6, 8, 8, 1, 1, 1, 1));

    // Streaming order with chunks of 2, 2 and 1 blocks
    sh = mk(MODE_WINO2, 18, 12, 40, 16, 1, 1, 2, 2);
    sh.stream = 1;
    l.push_back(sh);

    // Kept input with residual
    sh = mk(MODE_WINO2, 18, 12, 24, 16, 1, 1, 1, 1);
    sh.stream = 1;
    sh.keep = 1;
    sh.in_room = 1;
    sh.res = 1;
    l.push_back(sh);

    // Strips of 6, 6 and 5 tile columns with residual, and strips in the streaming order
    sh = mk(MODE_WINO2, 100, 8, 8, 16, 1, 1, 1, 1);
    sh.strip = 6;
    sh.res = 1;
    l.push_back(sh);
    sh = mk(MODE_WINO2, 60, 7, 20, 8, 0, 1, 2, 1);
    sh.strip = 4;
    sh.stream = 1;
    l.push_back(sh);

    // FP16, and a stride-2 direct layer between stride-2 F(2x2) layers
    sh = mk(MODE_WINO2, 22, 9, 16, 16, 1, 1, 1, 2);
    sh.fp16 = 1;
    l.push_back(sh);
    l.push_back(mk(MODE_DIRECT, 22, 9, 16, 16, 1, 1, 1, 2));
    l.push_back(mk(MODE_WINO2, 9, 13, 8, 8, 1, 1, 1, 1));

    // Regions with strips and residual that end exactly at the last scratchpad word
    sh = mk(MODE_WINO2, 41, 20, 16, 16, 1, 1, 2, 1);
    sh.strip = 4;
    sh.res = 1;
    sh.region_start = 65536 - region_words(sh);
    l.push_back(sh);
    run_layers(l);
  endtask

  // Sparse F(2x2) shape
  function automatic shape_t sparse_shape(input int in_w, input int in_h, input int in_c,
                                          input int out_c, input int band_rows, input int blocks);
    shape_t sh;
    sh = mk(MODE_WINO2, in_w, in_h, in_c, out_c, 1, 0, band_rows, blocks);
    sh.sparse = 1;
    return sh;
  endfunction

  // SPARSE: pairs in both loop orders, KEEP set and clear, odd and even IB, balanced
  // chunks of whole pairs, strips, residual and pooling, and dense layers in between
  task automatic test_sparse();
    shape_t l[$];
    shape_t sh;
    int base;

    // Resident order: one pair, odd IB with a partial last block, IB 1, two weight groups
    l.push_back(sparse_shape(14, 14, 16, 16, 2, 2));
    l.push_back(sparse_shape(11, 9, 37, 20, 2, 2));
    l.push_back(sparse_shape(9, 7, 5, 8, 1, 1));
    l.push_back(sparse_shape(20, 6, 24, 40, 1, 3));

    // Streaming order, KEEP set: IB 20 with BLOCKS 8 gives 4, 3 and 3 pairs
    sh = sparse_shape(9, 9, 160, 16, 2, 8);
    sh.stream = 1;
    sh.keep = 1;
    sh.in_room = 1;
    l.push_back(sh);

    // The same with KEEP clear, so each chunk loads 8, 6 and 6 blocks
    sh.keep = 0;
    sh.in_room = 0;
    l.push_back(sh);

    // BLOCKS 2 and 4 at even and odd IB, KEEP set and clear
    sh = sparse_shape(10, 6, 32, 16, 2, 2);
    sh.stream = 1;
    l.push_back(sh);
    sh = sparse_shape(10, 6, 37, 16, 2, 2);
    sh.stream = 1;
    l.push_back(sh);
    sh.keep = 1;
    sh.in_room = 1;
    l.push_back(sh);
    sh = sparse_shape(12, 5, 48, 8, 1, 4);
    sh.stream = 1;
    l.push_back(sh);
    sh = sparse_shape(12, 5, 53, 8, 1, 4);
    sh.stream = 1;
    l.push_back(sh);
    sh.keep = 1;
    sh.in_room = 1;
    sh.res = 1;
    l.push_back(sh);

    // Odd BLOCKS that cover IB: one chunk
    sh = sparse_shape(8, 6, 24, 16, 2, 3);
    sh.stream = 1;
    l.push_back(sh);
    sh = sparse_shape(8, 6, 40, 8, 1, 7);
    sh.stream = 1;
    sh.keep = 1;
    sh.in_room = 1;
    l.push_back(sh);

    // Strips in both orders, residual and pooling, row segments
    sh = sparse_shape(22, 12, 24, 16, 2, 2);
    sh.strip = 4;
    sh.res = 1;
    sh.pool = 1;
    l.push_back(sh);
    sh = sparse_shape(30, 7, 40, 16, 1, 2);
    sh.strip = 6;
    sh.stream = 1;
    l.push_back(sh);
    sh = sparse_shape(140, 3, 16, 8, 1, 1);
    l.push_back(sh);

    // Dense layers between sparse ones, with no fence
    l.push_back(mk(MODE_WINO2, 14, 14, 24, 16, 1, 0, 2, 2));
    l.push_back(sparse_shape(14, 14, 24, 16, 2, 2));
    l.push_back(mk(MODE_DIRECT, 12, 5, 24, 16, 1, 0, 2, 2));
    l.push_back(sparse_shape(7, 5, 13, 8, 1, 1));
    l[l.size()-1].pad = 0;

    // Alternate halves of the scratchpad, so that neighbours run side by side
    foreach (l[n]) begin
      if (region_words(l[n]) >= 32000) fail($sformatf("sparse layer %0d too large", n));
      l[n].region_start = (n % 2) ? 32768 : 0;
    end
    base = done_count;
    run_layers(l);
    foreach (l[n]) begin
      if (l[n].keep && l[n].stream && !keeps_input(l[n], desc_tab[base+n]))
        fail($sformatf("layer %0d: input not kept", base + n));
    end
  endtask

  // SPARSE descriptors that the checks refuse, and the weight-buffer fit in sets
  task automatic test_sparse_invalid();
    shape_t bad[$];
    int want[$];
    shape_t l[$];
    shape_t sh;

    // Check 2: SPARSE with FP16 or a mode other than F(2x2), also with STRIDE2
    sh = sparse_shape(18, 10, 8, 8, 1, 1);
    sh.mode = MODE_WINO4;
    sh.fp16 = 1;
    bad.push_back(sh);
    want.push_back(INV_FMT_MODE);
    sh.fp16 = 0;
    bad.push_back(sh);
    want.push_back(INV_FMT_MODE);
    sh = sparse_shape(18, 10, 8, 8, 1, 1);
    sh.fp16 = 1;
    bad.push_back(sh);
    want.push_back(INV_FMT_MODE);
    sh = sparse_shape(18, 10, 8, 8, 2, 1);
    sh.mode = MODE_DIRECT;
    bad.push_back(sh);
    want.push_back(INV_FMT_MODE);
    sh.s2 = 1;
    bad.push_back(sh);
    want.push_back(INV_FMT_MODE);
    sh = sparse_shape(18, 10, 16, 16, 2, 1);
    sh.mode = MODE_DW;
    bad.push_back(sh);
    want.push_back(INV_FMT_MODE);
    sh = sparse_shape(18, 10, 16, 16, 2, 1);
    sh.mode = MODE_CONV1;
    sh.pad = 0;
    bad.push_back(sh);
    want.push_back(INV_FMT_MODE);
    sh = sparse_shape(40, 1, 16, 16, 1, 1);
    sh.mode = MODE_MATMUL;
    sh.pad = 0;
    bad.push_back(sh);
    want.push_back(INV_FMT_MODE);

    // Check 3: SPARSE with STRIDE2
    sh = sparse_shape(20, 14, 16, 16, 2, 1);
    sh.s2 = 1;
    bad.push_back(sh);
    want.push_back(INV_STRIDE_MODE);

    // Check 9: odd BLOCKS below IB in the streaming order, at IB 4 and 5
    for (int c = 0; c < 4; c++) begin
      sh = sparse_shape(10, 6, (c < 2) ? 32 : 37, 8, 1, (c % 2) ? 3 : 1);
      sh.stream = 1;
      bad.push_back(sh);
      want.push_back(INV_BLOCKS);
    end
    sh = sparse_shape(10, 6, 37, 8, 1, 3);
    sh.stream = 1;
    sh.keep = 1;
    sh.in_room = 1;
    bad.push_back(sh);
    want.push_back(INV_BLOCKS);

    // Check 12: 79 sets in a resident group or a streaming chunk, against 78 that fit
    sh = sparse_shape(4, 2, 1249, 8, 1, 1);
    bad.push_back(sh);
    want.push_back(INV_GROUP_FIT);
    sh = sparse_shape(4, 2, 1264, 8, 1, 158);
    sh.stream = 1;
    bad.push_back(sh);
    want.push_back(INV_GROUP_FIT);
    sh = sparse_shape(4, 2, 1256, 8, 1, 157);
    sh.stream = 1;
    bad.push_back(sh);
    want.push_back(INV_GROUP_FIT);
    foreach (bad[n])
      expect_invalid(400 + n, bad[n], desc_of(bad[n], 0), want[n], $sformatf("SPARSE case %0d", n));
    repeat (100) @(posedge clk);
    if (!idle) fail("not idle after the invalid descriptors");

    // The fitting edge and the BLOCKS values that the checks accept, run in full
    l.push_back(sparse_shape(4, 2, 1241, 8, 1, 1));
    l.push_back(sparse_shape(4, 2, 208, 48, 1, 6));
    sh = sparse_shape(4, 2, 1264, 8, 1, 156);
    sh.stream = 1;
    l.push_back(sh);
    sh = sparse_shape(10, 6, 37, 8, 1, 3);
    l.push_back(sh);
    sh = sparse_shape(10, 6, 37, 8, 1, 5);
    sh.stream = 1;
    l.push_back(sh);
    sh = sparse_shape(10, 6, 5, 8, 1, 1);
    sh.stream = 1;
    l.push_back(sh);
    run_layers(l);
  endtask

  // FP16 F(4x4) in the streaming order, with strips and three chunks
  function automatic shape_t fp_strip_shape();
    shape_t sh;
    sh = mk(MODE_WINO4, 40, 9, 40, 16, 1, 0, 1, 2);
    sh.stream = 1;
    sh.fp16 = 1;
    sh.strip = 4;
    sh.in_room = keep_room;
    sh.keep = keep_room;
    return sh;
  endfunction

  // Layer cut off by reset, drop or error
  function automatic shape_t cut_layer();
    shape_t sh;
    sh = mk(MODE_DIRECT, 12, 5, 40, 16, 1, 0, 1, 2);
    sh.stream = 1;
    sh.in_room = keep_room;
    sh.keep = keep_room;
    if (fp_strip) sh = fp_strip_shape();

    // Sparse: IB 5 in three chunks of one pair, the last of one block
    if (random_sparse) begin
      sh = sparse_shape(12, 5, 40, 16, 1, 2);
      sh.stream = 1;
      sh.in_room = keep_room;
      sh.keep = keep_room;
    end
    return sh;
  endfunction

  // Layer run after the cut
  function automatic shape_t fresh_layer();
    shape_t sh;
    sh = mk(MODE_WINO2, 14, 14, 8, 16, 1, 0, 2, 2);
    if (fp_strip) begin
      sh.fp16  = 1;
      sh.strip = 2;
    end
    if (random_sparse) sh.sparse = 1;
    return sh;
  endfunction

  // Device idle and port models empty
  function automatic bit all_quiet();
    return idle && load_q.size() == 0 && read_q.size() == 0 && write_q.size() == 0 &&
        retire_q.size() == 0 && drain_q.size() == 0 && post_q.size() == 0;
  endfunction

  // Pulse clear and check the slots
  task automatic clear_block();
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    abort = 1'b0;
    drop_valid = 1'b0;
    @(negedge clk);
    for (int n = 0; n < SLOTS; n++)
      if (slot_state[n] != SLOT_FREE) fail($sformatf("slot %0d not free after the clear", n));
    if (kreq_q.size() != 0) fail("kernel requests left after the drop");
  endtask

  // Reset in mid-traffic, then a descriptor in the first cycle after reset
  task automatic test_reset();
    shape_t a, b, e;
    model_on = 0;
    a = mk(MODE_DIRECT, 20, 9, 13, 16, 1, 0, 1, 1);
    b = cut_layer();
    e = fresh_layer();
    place(0, a, 0);
    place(1, b, 20000);
    place(10, e, 0);
    send(0, desc_tab[0]);
    send(1, desc_tab[1]);
    while (!first_load_cycle.exists(1)) @(posedge clk);
    repeat ($urandom % 400) @(posedge clk);

    // Reset the device and the models, with a descriptor already waiting
    @(negedge clk);
    $display("reset at cycle %0d", cycle);
    rst_n = 1'b0;
    load_q.delete();
    read_q.delete();
    write_q.delete();
    retire_q.delete();
    drain_q.delete();
    post_q.delete();
    post_due.delete();
    kreq_q.delete();
    acc[0].valid = 0;
    acc[1].valid = 0;
    array_leave = -1;
    fp_fire_cycle = -1;
    desc = desc_tab[10];
    desc_idx = 10;
    desc_valid = 1'b1;
    repeat (3) begin
      @(negedge clk);
      if (desc_ready) fail("descriptor port ready during reset");
    end
    rst_n = 1'b1;
    @(negedge clk);
    if (dut.acc_state_r == 0) fail("descriptor not taken in the first cycle after reset");
    desc_valid = 1'b0;
    done_order.delete();
    while (done_order.size() == 0) @(posedge clk);
    repeat (200) @(posedge clk);
    if (done_order[0] != 10 || done_order.size() != 1) fail("only the new layer may complete");
    check_layer(10);
    if (!idle) fail("not idle after the last layer");
  endtask

  // Drop or abort in mid-layer, then clear and run a fresh layer
  task automatic test_drop(input bit use_abort, input bit wait_open);
    shape_t a, b, c, e;
    longint t0;
    model_on = 0;
    a = mk(MODE_DIRECT, 20, 9, 13, 16, 1, 0, 1, 1);
    b = cut_layer();
    c = mk(MODE_CONV1, 20, 7, 8, 40, 0, 0, 2, 2);
    e = fresh_layer();
    place(0, a, 0);
    place(1, b, 20000);
    place(2, c, 40000);
    place(3, e, 0);
    send(0, desc_tab[0]);
    send(1, desc_tab[1]);
    send(2, desc_tab[2]);
    while (!first_load_cycle.exists(1)) @(posedge clk);
    repeat (100 + $urandom % 200) @(posedge clk);

    // Drop or abort while the streaming layer has an accumulation open
    if (wait_open) begin
      while (!(acc[0].valid && acc[0].layer == 1) && !(acc[1].valid && acc[1].layer == 1))
      @(posedge clk);
      repeat ($urandom % 20) @(posedge clk);
      while (!dut.comp_open) @(posedge clk);
    end
    @(negedge clk);
    drop_cycle = cycle;
    if (use_abort) abort = 1'b1;
    else begin
      drop_idx   = 1;
      drop_valid = 1'b1;
    end
    $display("%s at cycle %0d", use_abort ? "abort" : "drop of descriptor 1", cycle);
    t0 = cycle;
    while (!all_quiet()) @(negedge clk);
    repeat (4) @(negedge clk);
    if (!idle) fail("idle dropped again with nothing to do");
    $display("idle %0d cycles later, %0d loads of dropped layers finished an open accumulation",
             cycle - t0, issued_after_drop);
    if (!use_abort && issued_after_drop > 6) fail("dropped layer kept loading");
    foreach (done_order[n]) if (done_order[n] != 0) fail("dropped descriptor completed");
    if (!use_abort && (done_order.size() != 1))
      fail($sformatf("older descriptor did not complete: %p", done_order));

    // Check that only an abort leaves an accumulation open, then empty the model with the clear
    if (!use_abort && (acc[0].valid || acc[1].valid)) fail("drop left an accumulation open");
    if (acc[0].valid || acc[1].valid) $display("abort left an accumulation open");
    acc[0].valid = 0;
    acc[1].valid = 0;
    clear_block();
    send(3, desc_tab[3]);
    await_last(3);
    check_layer(3);
    if (!idle) fail("not idle after the last layer");
  endtask

  initial begin
    string name;
    errors = 0;
    cycle = 0;
    done_count = 0;
    max_cycles = MAX_CYCLES_DEFAULT;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    quick = $test$plusargs("quick");
    fp_strip = $test$plusargs("fp_strip");
    keep_room = $test$plusargs("keep");
    random_s2 = $test$plusargs("s2w");
    random_sparse = $test$plusargs("sparse");
    plane_bytes = $test$plusargs("big_pitch") ? 32'h8000_0100 : PLANE_BYTES;
    if (!$value$plusargs("test=%s", name)) name = "shapes";
    rst_n = 1'b0;
    abort = 1'b0;
    drop_valid = 1'b0;
    drop_idx = '0;
    clear = 1'b0;
    drop_cycle = 0;
    hold_done_idx = -1;
    issued_after_drop = 0;
    desc_valid = 1'b0;
    desc = '0;
    desc_idx = '0;
    in_load[0] = '0;
    in_load[1] = '0;
    in_load[0].desc_idx = '1;
    in_load[1].desc_idx = '1;
    wgt_load[0] = '0;
    wgt_load[1] = '0;
    acc[0].valid = 0;
    acc[1].valid = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    $display("running %s", name);
    unique case (name)
      "shapes": test_shapes();
      "pool": test_pool();
      "stream": test_stream();
      "keep": test_keep();
      "keep_edge": test_keep_edge();
      "keep_clear": test_keep_clear();
      "keep_ignored": test_keep_ignored();
      "keep_error": test_keep_error();
      "keep_deep": test_keep_deep();
      "dw_stream": test_dw_stream();
      "invalid": test_invalid();
      "cross": test_cross();
      "cross_race": test_cross_race();
      "drop": test_drop(0, 0);
      "spad": test_spad();
      "reset": test_reset();
      "random": test_random();
      "abort": test_drop(1, 0);
      "drop_open": test_drop(0, 1);
      "abort_open": test_drop(1, 1);
      "wino4": test_wino4();
      "wino_s2": test_wino_s2();
      "strip": test_strip();
      "fp16": test_fp16();
      "format": test_format();
      "sparse": test_sparse();
      "sparse_invalid": test_sparse_invalid();
      default: fail({"unknown test ", name});
    endcase
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d checks failed", errors);
    $finish;
  end

endmodule
