// Kernel transform unit testbench

module tb_pnp_ktx;
  import pnp_pkg::*;

  localparam int unsigned HALF_PERIOD = 5;
  localparam int unsigned WBUF_WORDS = 2 * WBUF_HALF_WORDS;
  localparam int unsigned WORD_BYTES = WBUF_WW / 8;
  localparam int unsigned SET_BUDGET = 16;

  // A sparse set is read in 26 cycles, two words a cycle
  localparam int unsigned SPARSE_BUDGET = 26;
  localparam int unsigned SPARSE_WORDS = 52;
  localparam int unsigned SPARSE_SEL_BYTES = 128;
  localparam int unsigned SPARSE_POS_BYTES = 96;
  localparam int unsigned SPARSE_SUM_POS = 5;
  localparam int unsigned WATCHDOG = 200000;
  localparam int unsigned STALL_LIMIT = 5000;

  // F(2x2,3x3) kernel matrix scaled by two
  localparam int G2[4][3] = '{'{2, 0, 0}, '{1, 1, 1}, '{1, -1, 1}, '{0, 0, 2}};

  // F(3x3,2x2) kernel matrix scaled by two, for the stride-2 phases
  localparam int G2P[4][2] = '{'{2, 0}, '{1, 1}, '{1, -1}, '{0, 2}};
  localparam int PHASE_MAX = 512;

  localparam int unsigned FP_BUDGET = 64;
  localparam int unsigned CASE_WORDS = 1 << 21;
  localparam int unsigned CASE_MAGIC = 32'h4B54_5846;

  typedef struct {
    mode_e mode;
    logic half;
    int word;
    int tap;
    logic [LANES-1:0] in_mask;
    logic [LANES-1:0] pair_mask;
    bit sum_clear;
    bit sum_last;
    bit buffer;
    bit fp16;
    bit stride2;
    bit sparse;
    int round;
    int fp_index;
  } pass_s;

  typedef struct {
    int w[GROUPS][LANES][LANES];
    bit sel[GROUPS][LANES][LANES];
    mode_e mode;
    bit fp16;
    bit stride2;
    bit sparse;
    int zeroed;
    int low;
    int high;
    logic [GROUPS-1:0] groups;
  } set_s;

  // Select patterns and value patterns of packed sparse sets
  typedef enum int {
    SEL_CLEAR,
    SEL_SET,
    SEL_RANDOM
  } sel_kind_e;

  typedef enum int {
    VALUE_RANDOM,
    VALUE_EXTREME,
    VALUE_LOW,
    VALUE_HIGH
  } value_kind_e;

  // FP16 passes and their exact sets, from the fractions reference
  typedef struct {
    pass_s pass;
    int groups;
    int first;
  } fp_case_s;

  typedef struct {
    int s[LANES];
    bit buffer;
    bit sparse;
  } sums_s;

  typedef enum int {
    PHASE_RANDOM,
    PHASE_THROUGHPUT
  } phase_e;

  // Start the clock low with no edge at time zero, so the cycle process first runs at 10
  logic clk = 1'b0;
  logic rst_n;
  logic kreq_valid;
  kreq_t kreq;
  logic kreq_ready;
  logic kset_full;
  logic wbr_valid;
  wbuf_addr_t wbr_addr;
  wbuf_word_t [1:0] wbr_rdata;
  logic wbr_rvalid;
  logic wset_valid;
  logic [3:0] wset_group;
  logic wset_all;
  wset_t wset_data;
  wsel_t wset_sel;
  logic swapped;
  logic wsum_valid;
  logic wsum_buf;
  wsums_t wsum;
  logic wsum_ready;
  logic clear;
  logic idle;

  pnp_ktx dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_kreq_valid(kreq_valid),
      .i_kreq      (kreq),
      .o_kreq_ready(kreq_ready),
      .o_kset_full (kset_full),
      .o_wbr_valid (wbr_valid),
      .o_wbr_addr  (wbr_addr),
      .i_wbr_rdata (wbr_rdata),
      .i_wbr_rvalid(wbr_rvalid),
      .o_wset_valid(wset_valid),
      .o_wset_group(wset_group),
      .o_wset_all  (wset_all),
      .o_wset_data (wset_data),
      .o_wset_sel  (wset_sel),
      .i_swapped   (swapped),
      .o_wsum_valid(wsum_valid),
      .o_wsum_buf  (wsum_buf),
      .o_wsum      (wsum),
      .i_wsum_ready(wsum_ready),
      .i_clear     (clear),
      .o_idle      (idle)
  );

  // Weight buffer contents and the reads in flight
  wbuf_word_t wbuf[WBUF_WORDS];
  bit rd_pipe_valid[WBUF_RD_LAT];
  wbuf_addr_t rd_pipe_addr[WBUF_RD_LAT];

  // Passes waiting to be requested, and expected sets and sums
  pass_s todo[$];
  set_s exp_sets[$];
  sums_s exp_sums[$];
  int acc_sum[LANES];
  bit acc_open;
  bit next_buffer;

  // Array model: shadow set and swap control
  int shadow[GROUPS][LANES][LANES];
  bit shadow_sel[GROUPS][LANES][LANES];
  logic [GROUPS-1:0] shadow_written;
  bit shadow_taken;
  int swap_wait;
  int swap_delay_max;
  int swap_cycle;
  int full_seen_cycle;

  int cycle;
  int errors;
  int passes_accepted;
  int sets_checked;
  int sums_checked;
  int mode_count[8];
  int budget_worst;
  int budget_samples;
  int ready_prob;
  int gap_prob;
  phase_e phase;
  int last_progress;
  int tp_start_cycle;
  int tp_start_sets;
  bit hold_reset;
  bit do_clear;
  bit kreq_taken;
  logic [31:0] case_mem[CASE_WORDS];
  fp_case_s fp_cases[$];
  int fp_seed;
  int fp_sets_checked;
  int fp_values_checked;
  int fp_nan_seen;
  int fp_inf_seen;
  int fp_zero_seen;
  int fp_sub_seen;
  int fp_mode_count[8];
  int phase_sets;
  int phase_count[4];
  int phase_min;
  int phase_max;
  int phase_sums;
  int fp_phase_sets;
  int fp_phase_nan;
  int fp_phase_inf;
  int fp_phase_neg_zero;
  int fp_phase_small;
  int full_cycle;
  int set_gap_sum;
  int set_gap_count;
  bit measure_gaps;
  bit last_set_fp16;
  event sample_time;
  event sampled;

  // Sparse sets and their figures
  bit sparse_mix;
  bit last_set_sparse;
  int swap_delay_fixed;
  int sparse_sets;
  int sparse_sums;
  int sparse_sel_count[3];
  int sparse_low_seen;
  int sparse_high_seen;
  int sparse_sel_zeroed;
  int sparse_pair_off;
  int sparse_block_off;
  int sparse_odd_last;
  int sparse_packed;
  int sparse_switches;
  int last_accept_cycle;
  int accept_to_full;

  task automatic fail(string what);
    errors++;
    $display("TEST FAILED: cycle %0d: %s", cycle, what);
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $finish;
    end
  endtask

  function automatic int raw_byte(pass_s p, int b);
    int a;
    logic [7:0] v;
    a = (p.half ? WBUF_HALF_WORDS : 0) + ((p.word + b / WORD_BYTES) % WBUF_HALF_WORDS);
    v = wbuf[a][(b%WORD_BYTES)*8+:8];
    return int'($signed(v));
  endfunction

  // Raw tap t lies in stride-2 phase ph: row parity ph / 2, column parity ph % 2
  function automatic bit phase_tap(int ph, int t);
    return ((t / 3) % 2 == ph / 2) && ((t % 3) % 2 == ph % 2);
  endfunction

  // Raw weight of output lane o, input lane i and tap t, zero where the block has none
  function automatic int weight(pass_s p, int o, int i, int t);
    case (p.mode)
      MODE_DIRECT, MODE_WINO2: return raw_byte(p, (o * LANES + i) * 9 + t);
      MODE_DW: return (o == i) ? raw_byte(p, o * 9 + t) : 0;
      default: return (t == 0) ? raw_byte(p, o * LANES + i) : 0;
    endcase
  endfunction

  // Expected shadow set of a pass, every group
  function automatic set_s expected_fp_set(pass_s p);
    set_s e;
    fp_case_s c;
    c = fp_cases[p.fp_index];
    e.mode = p.mode;
    e.fp16 = 1'b1;
    e.stride2 = p.stride2;
    e.sparse = 1'b0;
    e.groups = '0;
    // Keep the set loops rolled in Verilator, whose unrolled copies of them
    // take the C++ compiler many minutes
    /*verilator unroll_disable*/
    for (int grp = 0; grp < GROUPS; grp++) begin
      for (int o = 0; o < LANES; o++) begin
        for (int i = 0; i < LANES; i++) begin
          e.w[grp][o][i]   = 0;
          e.sel[grp][o][i] = 1'b0;
        end
      end
    end
    /*verilator unroll_disable*/
    for (int grp = 0; grp < GROUPS; grp++) begin
      int src;
      if ((c.groups == 1) || (grp < c.groups)) begin
        src = (c.groups == 1) ? 0 : grp;
        e.groups[grp] = 1'b1;
        for (int o = 0; o < LANES; o++) begin
          for (int i = 0; i < LANES; i++) begin
            e.w[grp][o][i] = int'(case_mem[c.first+src*64+o*LANES+i]);
          end
        end
      end
    end
    return e;
  endfunction

  // Bit n of the sparse set of a pass, bytes little-endian from its first word
  function automatic bit set_bit(pass_s p, int n);
    int a;
    logic [7:0] v;
    a = (p.half ? WBUF_HALF_WORDS : 0) + ((p.word + n / 8 / WORD_BYTES) % WBUF_HALF_WORDS);
    v = wbuf[a][((n/8)%WORD_BYTES)*8+:8];
    return v[n%8];
  endfunction

  function automatic bit sparse_select(pass_s p, int pos, int o, int k);
    return set_bit(p, pos * 64 + o * 8 + k);
  endfunction

  // Entry value, 12-bit two's complement in the position's 768-bit field
  function automatic int sparse_value(pass_s p, int pos, int o, int k);
    int v;
    int first;
    v = 0;
    first = (SPARSE_SEL_BYTES + SPARSE_POS_BYTES * pos) * 8 + 12 * (o * 8 + k);
    for (int b = 0; b < 12; b++) begin
      if (set_bit(p, first + b)) v += 1 << b;
    end
    return (v >= 2048) ? v - 4096 : v;
  endfunction

  // An entry counts when its selected channel lies inside the channel count
  function automatic bit sparse_counts(pass_s p, int pos, int o, int k);
    return sparse_select(p, pos, o, k) ? p.pair_mask[k] : p.in_mask[k];
  endfunction

  // Expected sparse set: entries pass through, zero where they do not count
  function automatic set_s expected_sparse_set(pass_s p);
    set_s e;
    e.mode    = p.mode;
    e.fp16    = 1'b0;
    e.stride2 = 1'b0;
    e.sparse  = 1'b1;
    e.groups  = '1;
    e.zeroed  = 0;
    e.low     = 0;
    e.high    = 0;
    /*verilator unroll_disable*/
    for (int pos = 0; pos < GROUPS; pos++) begin
      for (int o = 0; o < LANES; o++) begin
        for (int k = 0; k < LANES; k++) begin
          e.sel[pos][o][k] = sparse_select(p, pos, o, k);
          e.w[pos][o][k]   = sparse_counts(p, pos, o, k) ? sparse_value(p, pos, o, k) : 0;
          if (!sparse_counts(p, pos, o, k) && (sparse_value(p, pos, o, k) != 0)) e.zeroed++;
          if (e.w[pos][o][k] == -2048) e.low++;
          if (e.w[pos][o][k] == 2047) e.high++;
        end
      end
    end
    return e;
  endfunction

  function automatic set_s expected_set(pass_s p);
    set_s e;
    if (p.fp16) return expected_fp_set(p);
    if (p.sparse) return expected_sparse_set(p);
    e.mode    = p.mode;
    e.fp16    = 1'b0;
    e.stride2 = p.stride2;
    e.sparse  = 1'b0;
    e.groups  = '1;
    /*verilator unroll_disable*/
    for (int o = 0; o < LANES; o++) begin
      for (int i = 0; i < LANES; i++) begin
        int g[3][3];
        int u[4][4];
        for (int t = 0; t < 9; t++) begin
          g[t/3][t%3] = weight(p, o, i, t);
        end
        for (int r = 0; r < 4; r++) begin
          for (int c = 0; c < 4; c++) begin
            u[r][c] = 0;
            for (int a = 0; a < 3; a++) begin
              for (int b = 0; b < 3; b++) begin
                u[r][c] += G2[r][a] * g[a][b] * G2[c][b];
              end
            end
          end
        end

        // Transform the phase's 2x2 sub-kernel in stride 2, zero beyond the 3x3 kernel
        if (p.stride2) begin
          int h[2][2];
          for (int a = 0; a < 2; a++) begin
            for (int b = 0; b < 2; b++) begin
              int ky;
              int kx;
              ky = 2 * a + p.round / 2;
              kx = 2 * b + p.round % 2;
              h[a][b] = ((ky <= 2) && (kx <= 2)) ? g[ky][kx] : 0;
            end
          end
          for (int r = 0; r < 4; r++) begin
            for (int c = 0; c < 4; c++) begin
              u[r][c] = 0;
              for (int a = 0; a < 2; a++) begin
                for (int b = 0; b < 2; b++) begin
                  u[r][c] += G2P[r][a] * h[a][b] * G2P[c][b];
                end
              end
            end
          end
        end
        for (int grp = 0; grp < GROUPS; grp++) begin
          int v;
          case (p.mode)
            MODE_WINO2: v = u[grp/4][grp%4];
            MODE_DIRECT, MODE_DW: v = g[p.tap/3][p.tap%3];
            default: v = g[0][0];
          endcase
          e.w[grp][o][i]   = p.in_mask[i] ? v : 0;
          e.sel[grp][o][i] = 1'b0;
        end
      end
    end
    return e;
  endfunction

  // Raw weight sums of one pass
  task automatic add_pass_sums(pass_s p);
    if (p.fp16) return;
    if (p.sparse) begin
      /*verilator unroll_disable*/
      for (int o = 0; o < LANES; o++) begin
        for (int k = 0; k < LANES; k++) begin
          if (sparse_counts(p, SPARSE_SUM_POS, o, k)) begin
            acc_sum[o] += sparse_value(p, SPARSE_SUM_POS, o, k);
          end
        end
      end
      return;
    end
    /*verilator unroll_disable*/
    for (int o = 0; o < LANES; o++) begin
      for (int i = 0; i < LANES; i++) begin
        if (!p.in_mask[i]) continue;
        case (p.mode)
          MODE_WINO2:
          for (int t = 0; t < 9; t++) begin
            if (!p.stride2 || phase_tap(p.round, t)) acc_sum[o] += weight(p, o, i, t);
          end
          MODE_DIRECT, MODE_DW: acc_sum[o] += weight(p, o, i, p.tap);
          default: acc_sum[o] += weight(p, o, i, 0);
        endcase
      end
    end
  endtask

  // Queue an accumulation of passes of one mode
  task automatic plan_accumulation(mode_e mode, int passes);
    logic [LANES-1:0] mask;
    logic half;
    mask = ($urandom_range(3) == 0) ? 8'($urandom()) : 8'hFF;
    if ($urandom_range(9) == 0) mask = 8'h00;
    half = 1'($urandom());
    for (int n = 0; n < passes; n++) begin
      pass_s p;
      int words;
      p.mode = mode;
      p.half = half;
      words  = (mode == MODE_CONV1 || mode == MODE_MATMUL) ? 2 : (mode == MODE_DW) ? 3 : 18;
      p.word = $urandom_range(WBUF_HALF_WORDS - 1);
      if ($urandom_range(3) != 0) p.word = $urandom_range(WBUF_HALF_WORDS - words);
      p.tap = (mode == MODE_DIRECT || mode == MODE_DW) ? (n % 9) : $urandom_range(15);
      if ((mode == MODE_DIRECT || mode == MODE_DW) && ($urandom_range(3) == 0)) begin
        p.tap = $urandom_range(8);
      end
      p.in_mask   = mask;
      p.pair_mask = '0;
      if (sparse_mix) p.pair_mask = 8'($urandom());
      p.sum_clear = (n == 0);
      p.sum_last = (n == passes - 1);
      p.buffer = next_buffer;
      p.fp16 = 1'b0;
      p.stride2 = 1'b0;
      p.sparse = 1'b0;
      p.round = 0;
      p.fp_index = -1;
      todo.push_back(p);
    end
    next_buffer = !next_buffer;
  endtask

  // Queue a stride-2 F(2x2) accumulation: four phase passes on each input block
  task automatic plan_phases(int blocks, int word = -1, int half = -1,
                             logic [LANES-1:0] mask = 8'hFF);
    if (half < 0) half = $urandom_range(1);
    if (word < 0) begin
      mask = ($urandom_range(3) == 0) ? 8'($urandom()) : 8'hFF;
      if ($urandom_range(9) == 0) mask = 8'h00;
    end
    for (int blk = 0; blk < blocks; blk++) begin
      int at;
      at = (word >= 0) ? word + 18 * blk : $urandom_range(WBUF_HALF_WORDS - 1);
      if ((word < 0) && ($urandom_range(3) != 0)) at = $urandom_range(WBUF_HALF_WORDS - 18);
      for (int ph = 0; ph < 4; ph++) begin
        pass_s p;
        p.mode = MODE_WINO2;
        p.half = 1'(half);
        p.word = at % WBUF_HALF_WORDS;
        p.tap = 0;
        p.in_mask = mask;
        p.pair_mask = '0;
        p.sum_clear = (blk == 0) && (ph == 0);
        p.sum_last = (blk == blocks - 1) && (ph == 3);
        p.buffer = next_buffer;
        p.fp16 = 1'b0;
        p.stride2 = 1'b1;
        p.sparse = 1'b0;
        p.round = ph;
        p.fp_index = -1;
        todo.push_back(p);
      end
    end
    next_buffer = !next_buffer;
  endtask

  // Pack one sparse set in the byte layout of the specification, then read it back
  task automatic pack_sparse(int half, int word, sel_kind_e sel_kind, value_kind_e value_kind);
    int u[GROUPS][LANES][LANES];
    bit sel[GROUPS][LANES][LANES];
    pass_s probe;
    /*verilator unroll_disable*/
    for (int pos = 0; pos < GROUPS; pos++) begin
      for (int o = 0; o < LANES; o++) begin
        for (int k = 0; k < LANES; k++) begin
          case (sel_kind)
            SEL_CLEAR: sel[pos][o][k] = 1'b0;
            SEL_SET:   sel[pos][o][k] = 1'b1;
            default:   sel[pos][o][k] = 1'($urandom());
          endcase
          case (value_kind)
            VALUE_LOW: u[pos][o][k] = -2048;
            VALUE_HIGH: u[pos][o][k] = 2047;
            VALUE_EXTREME: u[pos][o][k] = ($urandom_range(1) == 0) ? -2048 : 2047;
            default: u[pos][o][k] = int'($urandom_range(4095)) - 2048;
          endcase
        end
      end
    end

    // Write the select field, then each position's value field
    /*verilator unroll_disable*/
    for (int pos = 0; pos < GROUPS; pos++) begin
      for (int o = 0; o < LANES; o++) begin
        for (int k = 0; k < LANES; k++) begin
          int entry;
          int first;
          logic [11:0] bits;
          entry = o * LANES + k;
          put_set_bit(half, word, pos * 64 + entry, sel[pos][o][k]);
          bits  = 12'(u[pos][o][k]);
          first = (SPARSE_SEL_BYTES + pos * SPARSE_POS_BYTES) * 8 + 12 * entry;
          for (int b = 0; b < 12; b++) put_set_bit(half, word, first + b, bits[b]);
        end
      end
    end

    // Read the set back through the decoder that the expected sets use
    probe.half = 1'(half);
    probe.word = word;
    /*verilator unroll_disable*/
    for (int pos = 0; pos < GROUPS; pos++) begin
      for (int o = 0; o < LANES; o++) begin
        for (int k = 0; k < LANES; k++) begin
          if ((sparse_select(
                  probe, pos, o, k
              ) != sel[pos][o][k]) || (sparse_value(
                  probe, pos, o, k
              ) != u[pos][o][k])) begin
            fail($sformatf("packed sparse entry (%0d, %0d, %0d) reads back wrong", pos, o, k));
            return;
          end
        end
      end
    end
    sparse_packed++;
    sparse_sel_count[int'(sel_kind)]++;
  endtask

  // Bit n of a set: bit n mod 256 of its word n / 256, within the half
  task automatic put_set_bit(int half, int word, int n, bit v);
    int a;
    a = half * WBUF_HALF_WORDS + (word + n / WBUF_WW) % WBUF_HALF_WORDS;
    wbuf[a][n%WBUF_WW] = v;
  endtask

  // Queue the sparse passes of one output block, one pass per pair. The last pair
  // takes its own masks. A word below zero places each set at random.
  task automatic plan_sparse(int pairs, int word = -1, int half = -1,
                             logic [LANES-1:0] last_mask = 8'hFF,
                             logic [LANES-1:0] last_pair_mask = 8'hFF, bit random_masks = 1'b0);
    if (half < 0) half = $urandom_range(1);
    for (int j = 0; j < pairs; j++) begin
      pass_s p;
      bit last;
      last = (j == pairs - 1);
      p.mode = MODE_WINO2;
      p.half = 1'(half);
      p.word = (word >= 0) ? (word + SPARSE_WORDS * j) % WBUF_HALF_WORDS :
          $urandom_range(WBUF_HALF_WORDS - 1);
      p.tap = 0;
      p.in_mask = last ? last_mask : 8'hFF;
      p.pair_mask = last ? last_pair_mask : 8'hFF;
      if (random_masks) begin
        p.in_mask   = 8'($urandom());
        p.pair_mask = 8'($urandom());
      end
      p.sum_clear = (j == 0);
      p.sum_last = last;
      p.buffer = next_buffer;
      p.fp16 = 1'b0;
      p.stride2 = 1'b0;
      p.sparse = 1'b1;
      p.round = 0;
      p.fp_index = -1;
      todo.push_back(p);
    end
    next_buffer = !next_buffer;
  endtask

  // Queue a sparse output block with the masks of a random channel count
  task automatic plan_sparse_random();
    int pairs;
    logic [LANES-1:0] partial;
    pairs   = 1 + $urandom_range(3);
    partial = 8'hFF >> $urandom_range(7);
    case ($urandom_range(
        5
    ))
      0: plan_sparse(pairs);
      1: plan_sparse(pairs, -1, -1, 8'hFF, partial);
      2: plan_sparse(pairs, -1, -1, partial, 8'h00);
      3: plan_sparse(pairs, -1, -1, 8'hFF, 8'h00);
      4: plan_sparse(pairs, -1, -1, 8'hFF, 8'hFF, 1'b1);
      default: plan_sparse(pairs, $urandom_range(WBUF_HALF_WORDS - 1));
    endcase
  endtask

  // Fill raw blocks with -128 and 127 only: all of one value, or a random mix
  task automatic fill_extreme(int half, int word, int blocks);
    for (int n = 0; n < 18 * blocks; n++) begin
      int a;
      a = half * WBUF_HALF_WORDS + (word + n) % WBUF_HALF_WORDS;
      for (int b = 0; b < WORD_BYTES; b++) begin
        case ((n / 18) % 3)
          0: wbuf[a][b*8+:8] = 8'h80;
          1: wbuf[a][b*8+:8] = 8'h7F;
          default: wbuf[a][b*8+:8] = ($urandom_range(1) == 0) ? 8'h80 : 8'h7F;
        endcase
      end
    end
  endtask

  function automatic mode_e random_mode();
    case ($urandom_range(
        4
    ))
      0: return MODE_DIRECT;
      1: return MODE_WINO2;
      2: return MODE_DW;
      3: return MODE_CONV1;
      default: return MODE_MATMUL;
    endcase
  endfunction

  task automatic plan_random(int count);
    for (int n = 0; n < count; n++) begin
      mode_e mode;
      if (sparse_mix) begin
        if ($urandom_range(3) == 0) begin
          plan_sparse_random();
          continue;
        end
      end
      mode = random_mode();
      if ((mode == MODE_WINO2) && ($urandom_range(1) == 0)) begin
        plan_phases(1 + $urandom_range(2));
        continue;
      end
      plan_accumulation(mode, (mode == MODE_DIRECT || mode == MODE_DW) ? 9 * (1 + $urandom_range(1
                        )) : 1 + $urandom_range(4));
    end
  endtask

  // Write the cases with the fractions reference, then read them back
  task automatic load_fp_cases();
    string path;
    string command;
    int rc;
    int at;
    int count;
    path = $sformatf("build/ktx/fp_cases_s%0d_%0d.mem", fp_seed, $urandom_range(999999));
    command = $sformatf("python3 dv/ktx/fp_cases.py --seed %0d --out %s", fp_seed, path);
    $display("ktx test: %s", command);
    rc = $system(command);
    if (rc != 0) begin
      $display("TEST FAILED: case generator returned %0d", rc);
      $finish;
    end
    for (int a = 0; a < CASE_WORDS; a++) case_mem[a] = 'x;
    $readmemh(path, case_mem);
    void'($system({"rm -f ", path}));
    if (case_mem[0] !== CASE_MAGIC) begin
      $display("TEST FAILED: case file %s unreadable", path);
      $finish;
    end
    count = case_mem[1];
    at = 2;
    for (int a = 0; a < WBUF_WORDS; a++) begin
      for (int b = 0; b < WBUF_WW / 32; b++) wbuf[a][b*32+:32] = case_mem[at+a*(WBUF_WW/32)+b];
    end
    at += WBUF_WORDS * WBUF_WW / 32;
    for (int n = 0; n < count; n++) begin
      fp_case_s c;
      c.pass.mode = mode_e'(case_mem[at][2:0]);
      c.pass.half = case_mem[at+1][0];
      c.pass.word = case_mem[at+2];
      c.pass.tap = case_mem[at+3];
      c.pass.round = case_mem[at+4];
      c.pass.in_mask = case_mem[at+5][7:0];
      c.pass.sum_clear = case_mem[at+6][0];
      c.pass.sum_last = case_mem[at+6][1];
      c.pass.stride2 = case_mem[at+6][2];
      c.pass.fp16 = 1'b1;
      c.pass.sparse = 1'b0;
      c.pass.pair_mask = '0;
      c.pass.fp_index = n;
      c.groups = case_mem[at+7];
      c.first = at + 8;
      if ((c.groups != 1) && (c.groups != 4) && (c.groups != 16)) begin
        $display("TEST FAILED: case %0d has %0d groups", n, c.groups);
        $finish;
      end
      at = c.first + c.groups * 64;
      if ($isunknown(case_mem[at-1])) begin
        $display("TEST FAILED: case file ends inside case %0d", n);
        $finish;
      end
      fp_cases.push_back(c);
    end
    $display("ktx test: %0d FP16 passes read", fp_cases.size());
  endtask

  // Queue the FP16 cases of one mode, or of every mode when all is set; stride2 picks
  // the stride-2 F(2x2) cases (1), the others (0) or both (-1)
  task automatic plan_fp(mode_e mode, bit all, bit with_int8, int stride2 = -1);
    foreach (fp_cases[n]) begin
      pass_s p;
      if (!all && (fp_cases[n].pass.mode != mode)) continue;
      if ((stride2 >= 0) && (int'(fp_cases[n].pass.stride2) != stride2)) continue;
      p = fp_cases[n].pass;
      p.buffer = next_buffer;
      if (p.sum_last) next_buffer = !next_buffer;
      todo.push_back(p);
      if (with_int8 && sparse_mix && p.sum_last) begin
        if ($urandom_range(3) == 0) plan_sparse_random();
      end
      if (with_int8 && p.sum_last && ($urandom_range(3) == 0)) begin
        mode_e int8_mode;
        int8_mode = random_mode();
        plan_accumulation(
            int8_mode, (int8_mode == MODE_DIRECT || int8_mode == MODE_DW) ? 9 : 1 + $urandom_range(2
            ));
      end
    end
  endtask

  // Queue the F(4x4) passes of one position round, each closing its own accumulation
  task automatic plan_fp_round(int round);
    foreach (fp_cases[n]) begin
      pass_s p;
      if ((fp_cases[n].pass.mode != MODE_WINO4) || (fp_cases[n].pass.round != round)) continue;
      p = fp_cases[n].pass;
      p.sum_clear = 1'b1;
      p.sum_last = 1'b1;
      p.buffer = next_buffer;
      next_buffer = !next_buffer;
      todo.push_back(p);
    end
  endtask

  // Drive the request at the head of the plan
  task automatic drive_request();
    if (kreq_taken) begin
      kreq_valid = 1'b0;
      kreq_taken = 1'b0;
    end
    if (!rst_n || clear || (todo.size() == 0)) begin
      kreq_valid = 1'b0;
      return;
    end
    if (kreq_valid) begin
      return;
    end
    if ((gap_prob > 0) && ($urandom_range(99) < gap_prob)) begin
      return;
    end
    kreq_valid = 1'b1;
    kreq = '0;
    kreq.mode = todo[0].mode;
    kreq.half = todo[0].half;
    kreq.word = 12'(todo[0].word);
    kreq.tap = 4'(todo[0].tap);
    kreq.in_mask = todo[0].in_mask;
    kreq.pair_mask = todo[0].pair_mask;
    kreq.sparse = todo[0].sparse;
    kreq.sum_clear = todo[0].sum_clear;
    kreq.sum_last = todo[0].sum_last;
    kreq.buffer = todo[0].buffer;
    kreq.fp16 = todo[0].fp16;
    kreq.round = (todo[0].mode == MODE_WINO4) ? 2'(todo[0].round) : 2'($urandom());
    if (todo[0].mode == MODE_WINO2) kreq.round = '0;

    // Set the flag at random in the other modes too, as stride-2 direct layers do
    kreq.stride2 = todo[0].stride2;
    if (todo[0].stride2) begin
      kreq.round = 2'(todo[0].round);
    end else if (todo[0].mode != MODE_WINO2) begin
      kreq.stride2 = 1'($urandom());
    end
  endtask

  // Weight buffer model with the fixed read latency
  task automatic drive_wbuf();
    wbr_rvalid = rd_pipe_valid[WBUF_RD_LAT-1];
    if (rd_pipe_valid[WBUF_RD_LAT-1]) begin
      wbuf_addr_t a;
      a = rd_pipe_addr[WBUF_RD_LAT-1];
      wbr_rdata[0] = wbuf[a];
      wbr_rdata[1] = wbuf[{a[12], a[11:0]+12'd1}];
    end else begin
      wbr_rdata = 'x;
    end
  endtask

  task automatic sample_wbuf();
    for (int s = WBUF_RD_LAT - 1; s > 0; s--) begin
      rd_pipe_valid[s] = rd_pipe_valid[s-1];
      rd_pipe_addr[s]  = rd_pipe_addr[s-1];
    end
    rd_pipe_valid[0] = rst_n && wbr_valid;
    rd_pipe_addr[0]  = wbr_addr;
  endtask

  // FP32 words match bit for bit, except that any NaN matches any NaN
  function automatic bit fp_match(int got, int want);
    bit got_nan;
    bit want_nan;
    got_nan  = (got[30:23] == 8'hFF) && (got[22:0] != 0);
    want_nan = (want[30:23] == 8'hFF) && (want[22:0] != 0);
    if (want_nan) return got_nan;
    return got == want;
  endfunction

  task automatic count_fp_value(int want);
    fp_values_checked++;
    if ((want[30:23] == 8'hFF) && (want[22:0] != 0)) fp_nan_seen++;
    else if (want[30:23] == 8'hFF) fp_inf_seen++;
    else if (want[30:0] == 0) fp_zero_seen++;
    else if (want[30:23] < 8'd103) fp_sub_seen++;
  endtask

  task automatic count_phase_value(bit fp16, int want);
    if (!fp16) begin
      if (want < phase_min) phase_min = want;
      if (want > phase_max) phase_max = want;
      if ((want > PHASE_MAX) || (want < -PHASE_MAX)) begin
        fail($sformatf("expected stride-2 weight %0d beyond %0d", want, PHASE_MAX));
      end
    end else if ((want[30:23] == 8'hFF) && (want[22:0] != 0)) begin
      fp_phase_nan++;
    end else if (want[30:23] == 8'hFF) begin
      fp_phase_inf++;
    end else if (want == 32'h8000_0000) begin
      fp_phase_neg_zero++;
    end else if ((want[30:0] != 0) && (want[30:23] < 8'd103)) begin
      fp_phase_small++;
    end
  endtask

  // Compare the complete shadow set with the oldest expected set
  task automatic check_shadow();
    set_s e;
    if (exp_sets.size() == 0) begin
      fail("shadow set full with no pass accepted");
      return;
    end
    e = exp_sets.pop_front();
    if (shadow_written != e.groups) begin
      fail($sformatf("shadow set full with groups %h written, expected %h", shadow_written, e.groups
           ));
    end
    /*verilator unroll_disable*/
    for (int grp = 0; grp < GROUPS; grp++) begin
      if (!e.groups[grp]) continue;
      for (int o = 0; o < LANES; o++) begin
        for (int i = 0; i < LANES; i++) begin
          bit ok;
          ok = e.fp16 ?
              fp_match(shadow[grp][o][i], e.w[grp][o][i]) : (shadow[grp][o][i] == e.w[grp][o][i]);
          if (e.fp16) count_fp_value(e.w[grp][o][i]);
          if (e.stride2) count_phase_value(e.fp16, e.w[grp][o][i]);
          if (!ok) begin
            fail($sformatf(
                 "%s%s set group %0d weight [%0d][%0d] is %h, expected %h",
                 e.fp16 ? "FP16 " : "",
                 e.sparse ? "sparse" : e.mode.name(),
                 grp,
                 o,
                 i,
                 shadow[grp][o][i],
                 e.w[grp][o][i]
                 ));
            return;
          end
          if (shadow_sel[grp][o][i] != e.sel[grp][o][i]) begin
            fail($sformatf(
                 "%s set group %0d select [%0d][%0d] is %0d, expected %0d",
                 e.sparse ? "sparse" : e.mode.name(),
                 grp,
                 o,
                 i,
                 shadow_sel[grp][o][i],
                 e.sel[grp][o][i]
                 ));
            return;
          end
        end
      end
    end
    sets_checked++;
    last_set_fp16 = e.fp16;
    if (e.sparse != last_set_sparse) sparse_switches++;
    last_set_sparse = e.sparse;
    if (e.sparse) begin
      sparse_sets++;
      sparse_sel_zeroed += e.zeroed;
      sparse_low_seen += e.low;
      sparse_high_seen += e.high;
    end else if (e.stride2) begin
      if (e.fp16) fp_phase_sets++;
      else phase_sets++;
    end else if (e.fp16) begin
      fp_sets_checked++;
      fp_mode_count[int'(e.mode)]++;
    end else begin
      mode_count[int'(e.mode)]++;
    end
    shadow_written = '0;
  endtask

  // Sample the outputs of this cycle
  task automatic sample_cycle();
    // Requests accepted
    if (kreq_valid && kreq_ready) begin
      pass_s p;
      p = todo.pop_front();
      exp_sets.push_back(expected_set(p));
      if (p.sum_clear) begin
        for (int o = 0; o < LANES; o++) acc_sum[o] = 0;
        acc_open = 1'b1;
      end
      if (!acc_open) fail("pass without an open accumulation");
      add_pass_sums(p);
      if (p.stride2) phase_count[p.round]++;
      if (p.sparse) begin
        if (p.pair_mask == '0) sparse_odd_last++;
        else if (p.pair_mask != '1) sparse_pair_off++;
        if (p.in_mask != '1) sparse_block_off++;
      end
      if (p.sum_last) begin
        sums_s s;
        for (int o = 0; o < LANES; o++) s.s[o] = acc_sum[o];
        s.buffer = p.buffer;
        s.sparse = p.sparse;
        exp_sums.push_back(s);
        if (p.stride2) phase_sums++;
        acc_open = 1'b0;
      end
      passes_accepted++;
      last_progress = cycle;
      last_accept_cycle = cycle;
      kreq_taken = 1'b1;
    end

    // Shadow writes
    if (wset_valid) begin
      if (kset_full && !swapped) begin
        fail("shadow written while full");
      end
      if ((exp_sets.size() != 0) && exp_sets[0].sparse && wset_all) begin
        fail("sparse set written to every group at once");
      end
      /*verilator unroll_disable*/
      for (int grp = 0; grp < GROUPS; grp++) begin
        if (wset_all || (int'(wset_group) == grp)) begin
          if (shadow_written[grp]) fail($sformatf("group %0d written twice", grp));
          shadow_written[grp] = 1'b1;
          for (int o = 0; o < LANES; o++) begin
            for (int i = 0; i < LANES; i++) begin
              shadow[grp][o][i] = int'(wset_data[o][i]);
              shadow_sel[grp][o][i] = wset_sel[o][i];
            end
          end
        end
      end
    end

    // Sums taken by post-processing
    if (wsum_valid && wsum_ready) begin
      sums_s e;
      if (exp_sums.size() == 0) begin
        fail("weight sums offered with no accumulation closed");
      end else begin
        e = exp_sums.pop_front();
        if (wsum_buf != e.buffer)
          fail($sformatf("sum buffer %0d, expected %0d", wsum_buf, e.buffer));
        for (int o = 0; o < LANES; o++) begin
          if (int'(wsum[o]) != e.s[o]) begin
            fail($sformatf("weight sum of lane %0d is %0d, expected %0d", o, wsum[o], e.s[o]));
          end
        end
        sums_checked++;
        if (e.sparse) sparse_sums++;
        last_progress = cycle;
      end
    end

    // The sequencer needs a falling o_kset_full after each swap
    if ((swap_cycle >= 0) && (cycle == swap_cycle + 1) && kset_full) begin
      fail("o_kset_full did not fall after the swap");
    end

    // Set completion and the swap budget
    if (kset_full && !shadow_taken && !swapped) begin
      if (measure_gaps && (full_cycle >= 0)) begin
        set_gap_sum += cycle - full_cycle;
        set_gap_count++;
      end
      full_cycle = cycle;
      accept_to_full = cycle - last_accept_cycle;
      check_shadow();
      shadow_taken = 1'b1;
      full_seen_cycle = cycle;
      if (swap_cycle >= 0) begin
        int took;
        took = cycle - swap_cycle;
        if ((phase == PHASE_THROUGHPUT) && (sets_checked - tp_start_sets > 2)) begin
          int budget;
          budget = last_set_fp16 ? FP_BUDGET : last_set_sparse ? SPARSE_BUDGET : SET_BUDGET;
          budget_samples++;
          if (took > budget_worst) budget_worst = took;
          if (took > budget) begin
            fail($sformatf("set complete %0d cycles after the swap, budget %0d", took, budget));
          end
        end
      end
      swap_wait = (swap_delay_max == 0) ? 0 : $urandom_range(swap_delay_max);
      if (swap_delay_fixed >= 0) swap_wait = swap_delay_fixed;
      last_progress = cycle;
    end

    sample_wbuf();
  endtask

  // Array model: take the set after a delay, then report the swap a cycle later
  task automatic drive_swap();
    swapped = 1'b0;
    if (!rst_n || clear || !shadow_taken) return;
    if (swap_wait > 0) begin
      swap_wait--;
      return;
    end
    swapped = 1'b1;
    shadow_taken = 1'b0;
    swap_cycle = cycle;
  endtask

  // Forget the plan; the weight buffer keeps its reads in flight unless it is reset too
  task automatic forget_all(bit keep_reads = 1'b0);
    todo.delete();
    exp_sets.delete();
    exp_sums.delete();
    acc_open = 1'b0;
    shadow_written = '0;
    shadow_taken = 1'b0;
    swap_cycle = -1;
    kreq_taken = 1'b1;
    if (!keep_reads) begin
      for (int s = 0; s < WBUF_RD_LAT; s++) rd_pipe_valid[s] = 1'b0;
    end
  endtask

  // Drive after the falling edge and sample one time unit before the rising one. The
  // cycle is split over processes without delays, because Verilator copies every task
  // that a delayed process calls into one coroutine, far too large for the C++ compiler.
  always @(negedge clk) begin
    cycle++;
    rst_n = !hold_reset;
    clear = do_clear;
    do_clear = 1'b0;
    drive_wbuf();
    drive_swap();
    drive_request();
    wsum_ready = ($urandom_range(99) < ready_prob);
  end

  initial begin
    forever begin
      @(negedge clk);
      #(HALF_PERIOD - 1);
      ->sample_time;
    end
  end

  always @(sample_time) begin
    if (rst_n && !clear) sample_cycle();
    else sample_wbuf();
    if (cycle - last_progress > STALL_LIMIT) begin
      $display("TEST FAILED: no progress for %0d cycles", STALL_LIMIT);
      $finish;
    end
    ->sampled;
  end

  // Wait for the end of the next cycle
  task automatic step();
    @(sampled);
  endtask

  task automatic run_until_drained(int limit);
    int n;
    n = 0;
    while (((todo.size() != 0) || (exp_sets.size() != 0) || (exp_sums.size() != 0)) && (n < limit)) begin
      step();
      n++;
    end
    if (n >= limit) fail("plan did not drain");
  endtask

  // Back-to-back sets of one FP16 mode, the array swapping as soon as each is full
  task automatic measure_fp(mode_e mode, int round = -1, int stride2 = -1);
    int start;
    int sets;
    int average;
    string label;
    phase = PHASE_THROUGHPUT;
    ready_prob = 100;
    gap_prob = 0;
    swap_delay_max = 0;
    budget_samples = 0;
    budget_worst = 0;
    set_gap_sum = 0;
    set_gap_count = 0;
    full_cycle = -1;
    measure_gaps = 1'b1;
    tp_start_sets = sets_checked;
    start = cycle;
    if (round >= 0) begin
      plan_fp_round(round);
      plan_fp_round(round);
    end else begin
      plan_fp(mode, 1'b0, 1'b0, stride2);
      plan_fp(mode, 1'b0, 1'b0, stride2);
    end
    run_until_drained(40000);
    measure_gaps = 1'b0;
    sets = sets_checked - tp_start_sets;
    label = mode.name();
    if (round >= 0) label = $sformatf("%s round %0d", label, round);
    if (stride2 == 1) label = {label, " stride 2"};
    average = set_gap_count ? (10 * set_gap_sum / set_gap_count) : 0;
    $display(
        "cycle %0d: FP16 %s: %0d sets in %0d cycles, %0d.%0d cycles per set, worst swap to full %0d",
        cycle, label, sets, cycle - start, average / 10, average % 10, budget_worst);
    if ((sets == 0) || (budget_samples == 0)) fail($sformatf("no %s sets measured", mode.name()));
  endtask

  task automatic run_fp();
    load_fp_cases();

    // Every case once, with gaps, delayed swaps, held sums and INT8 layers between
    phase = PHASE_RANDOM;
    $display("ktx test: FP16 cases with random delays and INT8 accumulations between");
    ready_prob = 60;
    gap_prob = 30;
    swap_delay_max = 20;
    plan_fp(MODE_DIRECT, 1'b1, 1'b1);
    run_until_drained(100000);

    // Clear in the middle of FP16 sets, then run them all again
    $display("cycle %0d: clear in the middle of FP16 sets", cycle);
    plan_fp(MODE_WINO4, 1'b0, 1'b0);
    for (int n = 0; n < 50 + $urandom_range(100); n++) step();
    do_clear = 1'b1;
    forget_all(1'b1);
    step();
    plan_fp(MODE_WINO4, 1'b0, 1'b1);
    run_until_drained(100000);

    // Reset in the middle of FP16 sets
    $display("cycle %0d: reset in FP16 traffic", cycle);
    plan_fp(MODE_WINO2, 1'b0, 1'b0);
    for (int n = 0; n < 40 + $urandom_range(80); n++) step();
    hold_reset = 1'b1;
    forget_all();
    repeat (1 + $urandom_range(3)) step();
    hold_reset = 1'b0;
    plan_fp(MODE_DIRECT, 1'b1, 1'b0);
    run_until_drained(100000);

    // Cycles per set in every FP16 mode
    measure_fp(MODE_WINO4);
    measure_fp(MODE_WINO4, 0);
    measure_fp(MODE_WINO4, 2);
    measure_fp(MODE_WINO2, -1, 0);
    measure_fp(MODE_WINO2, -1, 1);
    measure_fp(MODE_DIRECT);
    measure_fp(MODE_DW);
    measure_fp(MODE_CONV1);
    measure_fp(MODE_MATMUL);

    for (int n = 0; n < 20; n++) step();
    $display(
        "ktx test: %0d FP16 sets and %0d FP32 values checked (%0d NaN, %0d infinite, %0d zero, %0d below 2^-24)",
        fp_sets_checked, fp_values_checked, fp_nan_seen, fp_inf_seen, fp_zero_seen, fp_sub_seen);
    $display(
        "ktx test: FP16 sets by mode: direct %0d, F(2x2) %0d, F(4x4) %0d, depthwise %0d, 1x1 %0d, matmul %0d",
        fp_mode_count[MODE_DIRECT], fp_mode_count[MODE_WINO2], fp_mode_count[MODE_WINO4],
        fp_mode_count[MODE_DW], fp_mode_count[MODE_CONV1], fp_mode_count[MODE_MATMUL]);
    $display(
        "ktx test: %0d FP16 stride-2 sets checked (%0d NaN, %0d infinite, %0d -0, %0d nonzero below 2^-24)",
        fp_phase_sets, fp_phase_nan, fp_phase_inf, fp_phase_neg_zero, fp_phase_small);
    for (int m = 0; m < 6; m++) begin
      if (fp_mode_count[m] < 3) fail($sformatf("FP16 mode %0d barely run", m));
    end
    if ((fp_nan_seen == 0) || (fp_inf_seen == 0) || (fp_zero_seen == 0)) begin
      fail("no NaN, infinite or zero weight was checked");
    end
    if ((fp_phase_sets < 8) || (fp_phase_nan == 0) || (fp_phase_inf == 0) ||
        (fp_phase_neg_zero == 0) || (fp_phase_small == 0)) begin
      fail("too few stride-2 sets, or no NaN, infinite, -0 or small stride-2 weight checked");
    end
  endtask

  // Pack the sets of one output block at consecutive sets from word, then queue them
  task automatic plan_packed(int pairs, int half, int word, sel_kind_e sel_kind,
                             value_kind_e value_kind, logic [LANES-1:0] last_mask,
                             logic [LANES-1:0] last_pair_mask);
    for (int j = 0; j < pairs; j++) begin
      sel_kind_e kind;
      kind = sel_kind;

      // Keep the selects of a lone last block clear, as the layout asks, unless all are set
      if ((j == pairs - 1) && (last_pair_mask == '0) && (sel_kind == SEL_RANDOM)) kind = SEL_CLEAR;
      pack_sparse(half, (word + SPARSE_WORDS * j) % WBUF_HALF_WORDS, kind, value_kind);
    end
    plan_sparse(pairs, word, half, last_mask, last_pair_mask);
  endtask

  // One sparse or dense F(2x2) set into an empty shadow set: acceptance to full
  task automatic measure_first(bit sparse, output int took);
    phase = PHASE_RANDOM;
    ready_prob = 100;
    gap_prob = 0;
    swap_delay_max = 0;
    while (kset_full || shadow_taken || !idle) step();
    if (sparse) plan_sparse(1);
    else plan_accumulation(MODE_WINO2, 1);
    run_until_drained(2000);
    took = accept_to_full;
  endtask

  // Back-to-back sparse sets with the swap a fixed delay after each full set
  task automatic measure_sparse(int delay);
    int start;
    int sets;
    int average;
    phase = PHASE_THROUGHPUT;
    ready_prob = 100;
    gap_prob = 0;
    swap_delay_max = 0;
    swap_delay_fixed = delay;
    budget_samples = 0;
    budget_worst = 0;
    set_gap_sum = 0;
    set_gap_count = 0;
    full_cycle = -1;
    measure_gaps = 1'b1;
    tp_start_sets = sets_checked;
    start = cycle;
    for (int n = 0; n < 30; n++) plan_sparse(1 + $urandom_range(7));
    run_until_drained(40000);
    measure_gaps = 1'b0;
    swap_delay_fixed = -1;
    sets = sets_checked - tp_start_sets;
    average = set_gap_count ? (10 * set_gap_sum / set_gap_count) : 0;
    $display(
        "cycle %0d: sparse, swap %0d cycles after full: %0d sets in %0d cycles, %0d.%0d cycles per set, worst swap to full %0d over %0d sets",
        cycle, delay, sets, cycle - start, average / 10, average % 10, budget_worst,
        budget_samples);
    if (budget_samples < 100) fail("too few sparse budget samples");
  endtask

  task automatic run_sparse();
    int first_sparse;
    int first_dense;
    sparse_mix = 1'b1;

    // Packed sets: every select pattern with every value pattern and the masks of four
    // channel counts (whole blocks, a partial second block, a lone partial or whole block)
    phase = PHASE_RANDOM;
    $display("ktx test: packed sparse sets, every select and value pattern");
    ready_prob = 60;
    gap_prob = 30;
    swap_delay_max = 20;
    for (int sel = 0; sel < 3; sel++) begin
      for (int value = 0; value < 4; value++) begin
        logic [LANES-1:0] partial;
        int pairs;
        int half;
        int word;
        pairs   = 1 + $urandom_range(3);
        half    = $urandom_range(1);
        word    = $urandom_range(WBUF_HALF_WORDS - 1);
        partial = 8'hFF >> (1 + $urandom_range(6));
        case ((sel + value) % 4)
          0: plan_packed(pairs, half, word, sel_kind_e'(sel), value_kind_e'(value), 8'hFF, 8'hFF);
          1: plan_packed(pairs, half, word, sel_kind_e'(sel), value_kind_e'(value), 8'hFF, partial);
          2: plan_packed(pairs, half, word, sel_kind_e'(sel), value_kind_e'(value), partial, 8'h00);
          default:
          plan_packed(pairs, half, word, sel_kind_e'(sel), value_kind_e'(value), 8'hFF, 8'h00);
        endcase
        run_until_drained(20000);
      end
    end

    // Long weight sums: eight pairs at the extreme values, one output block wrapping the half
    $display("cycle %0d: weight sums over eight sparse requests", cycle);
    plan_packed(8, 0, WBUF_HALF_WORDS - 30, SEL_CLEAR, VALUE_LOW, 8'hFF, 8'hFF);
    run_until_drained(20000);
    plan_packed(8, 1, $urandom_range(WBUF_HALF_WORDS - 1), SEL_SET, VALUE_HIGH, 8'hFF, 8'hFF);
    run_until_drained(20000);
    plan_packed(7, 1, $urandom_range(WBUF_HALF_WORDS - 1), SEL_RANDOM, VALUE_EXTREME, 8'hFF, 8'h1F);
    plan_packed(5, 0, $urandom_range(WBUF_HALF_WORDS - 1), SEL_RANDOM, VALUE_RANDOM, 8'h07, 8'h00);
    run_until_drained(20000);

    // Sparse requests among dense INT8 and stride-2 ones, with delays and back-pressure
    $display("cycle %0d: sparse passes among every INT8 mode", cycle);
    plan_random(60);
    run_until_drained(60000);

    // Hold the sums while sparse and dense sets keep loading
    $display("cycle %0d: sums held back while sparse sets keep loading", cycle);
    ready_prob = 0;
    swap_delay_max = 3;
    plan_sparse(2);
    plan_accumulation(MODE_WINO2, 1);
    plan_sparse(1, -1, -1, 8'hFF, 8'h00);
    plan_sparse(3);
    plan_phases(1);
    plan_sparse(2, -1, -1, 8'h3F, 8'h00);
    plan_accumulation(MODE_CONV1, 2);
    plan_sparse(4);
    for (int n = 0; n < 600; n++) step();
    ready_prob = 60;
    swap_delay_max = 20;
    run_until_drained(20000);

    // Clear in the middle of sparse sets, then reset in the middle of them
    $display("cycle %0d: clear in the middle of sparse sets", cycle);
    for (int n = 0; n < 6; n++) plan_sparse_random();
    for (int n = 0; n < 30 + $urandom_range(120); n++) step();
    do_clear = 1'b1;
    forget_all(1'b1);
    step();
    plan_random(10);
    run_until_drained(20000);
    $display("cycle %0d: reset in sparse traffic", cycle);
    for (int n = 0; n < 6; n++) plan_sparse_random();
    for (int n = 0; n < 30 + $urandom_range(120); n++) step();
    hold_reset = 1'b1;
    forget_all();
    repeat (1 + $urandom_range(3)) step();
    hold_reset = 1'b0;
    plan_random(10);
    run_until_drained(20000);

    // Acceptance to full into an empty shadow set
    measure_first(1'b1, first_sparse);
    measure_first(1'b0, first_dense);
    $display(
        "cycle %0d: acceptance to full, one set into an empty shadow set: sparse %0d cycles, dense F(2x2) %0d cycles",
        cycle, first_sparse, first_dense);

    // Swap to full with the requests waiting
    measure_sparse(0);
    measure_sparse(9);

    for (int n = 0; n < 20; n++) step();
    $display("ktx test: %0d passes, %0d sets and %0d sums checked", passes_accepted, sets_checked,
             sums_checked);
    $display(
        "ktx test: %0d sparse sets and %0d sparse sums checked, %0d switches between sparse and dense sets",
        sparse_sets, sparse_sums, sparse_switches);
    $display(
        "ktx test: %0d sets packed (selects clear %0d, set %0d, random %0d), %0d entries at -2048, %0d at 2047, %0d zeroed outside the channels",
        sparse_packed, sparse_sel_count[SEL_CLEAR], sparse_sel_count[SEL_SET],
        sparse_sel_count[SEL_RANDOM], sparse_low_seen, sparse_high_seen, sparse_sel_zeroed);
    $display(
        "ktx test: sparse requests with lanes off in block 2j %0d, in block 2j+1 %0d, with no block 2j+1 %0d",
        sparse_block_off, sparse_pair_off, sparse_odd_last);
    $display(
        "ktx test: dense sets by mode: direct %0d, F(2x2) %0d, depthwise %0d, 1x1 %0d, matmul %0d, stride-2 %0d",
        mode_count[MODE_DIRECT], mode_count[MODE_WINO2], mode_count[MODE_DW],
        mode_count[MODE_CONV1], mode_count[MODE_MATMUL], phase_sets);
    if ((sparse_sets < 200) || (sparse_sums < 40) || (sparse_switches < 20)) begin
      fail("too few sparse sets, sums or switches between sparse and dense sets");
    end
    if ((sparse_sel_count[SEL_CLEAR] == 0) || (sparse_sel_count[SEL_SET] == 0) ||
        (sparse_sel_count[SEL_RANDOM] == 0) || (sparse_low_seen == 0) || (sparse_high_seen == 0) ||
        (sparse_sel_zeroed == 0)) begin
      fail("a select pattern, an extreme value or a zeroed entry was not checked");
    end
    if ((sparse_block_off == 0) || (sparse_pair_off == 0) || (sparse_odd_last == 0)) begin
      fail("a mask case was not run");
    end
    if ((mode_count[MODE_DIRECT] < 5) || (mode_count[MODE_WINO2] < 5) || (phase_sets < 8)) begin
      fail("too few dense sets among the sparse ones");
    end
  endtask

  initial begin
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
    cycle = 0;
    passes_accepted = 0;
    sets_checked = 0;
    sums_checked = 0;
    budget_worst = 0;
    budget_samples = 0;
    last_progress = 0;
    next_buffer = 1'b0;
    for (int m = 0; m < 8; m++) mode_count[m] = 0;
    for (int m = 0; m < 8; m++) fp_mode_count[m] = 0;
    fp_sets_checked = 0;
    fp_values_checked = 0;
    fp_nan_seen = 0;
    fp_inf_seen = 0;
    fp_zero_seen = 0;
    fp_sub_seen = 0;
    phase_sets = 0;
    phase_sums = 0;
    phase_min = 0;
    phase_max = 0;
    for (int ph = 0; ph < 4; ph++) phase_count[ph] = 0;
    fp_phase_sets = 0;
    fp_phase_nan = 0;
    fp_phase_inf = 0;
    fp_phase_neg_zero = 0;
    fp_phase_small = 0;
    full_cycle = -1;
    measure_gaps = 1'b0;
    last_set_fp16 = 1'b0;
    last_set_sparse = 1'b0;
    swap_delay_fixed = -1;
    sparse_sets = 0;
    sparse_sums = 0;
    for (int k = 0; k < 3; k++) sparse_sel_count[k] = 0;
    sparse_low_seen = 0;
    sparse_high_seen = 0;
    sparse_sel_zeroed = 0;
    sparse_pair_off = 0;
    sparse_block_off = 0;
    sparse_odd_last = 0;
    sparse_packed = 0;
    sparse_switches = 0;
    last_accept_cycle = 0;
    accept_to_full = 0;
    sparse_mix = $test$plusargs("sparse_mix");
    for (int a = 0; a < WBUF_WORDS; a++) begin
      for (int b = 0; b < WBUF_WW / 32; b++) wbuf[a][b*32+:32] = $urandom();
    end
    for (int a = 0; a < 64; a++) begin
      wbuf[$urandom_range(WBUF_WORDS-1)] = ($urandom_range(1) == 0) ?
          {WBUF_WW / 8{8'h80}} : {WBUF_WW / 8{8'h7F}};
    end
    kreq_valid = 1'b0;
    kreq = '0;
    swapped = 1'b0;
    wsum_ready = 1'b0;
    clear = 1'b0;
    wbr_rvalid = 1'b0;
    wbr_rdata = '0;
    forget_all();

    hold_reset = 1'b1;
    do_clear = 1'b0;
    rst_n = 1'b0;
    repeat (4) step();
    hold_reset = 1'b0;

    if ($test$plusargs("sparse_run")) begin
      run_sparse();
      if (idle !== 1'b1) fail("unit not idle at the end");
      if (errors == 0) begin
        $display("TEST PASSED");
      end else begin
        $display("TEST FAILED: %0d errors", errors);
      end
      $finish;
    end

    if ($value$plusargs("fp_seed=%d", fp_seed)) begin
      run_fp();
      if (sparse_mix && (sparse_sets < 10)) fail("too few sparse sets among the FP16 ones");
      if (sparse_mix) begin
        $display("ktx test: %0d sparse sets and %0d sparse sums among the FP16 sets", sparse_sets,
                 sparse_sums);
      end
      if (idle !== 1'b1) fail("unit not idle at the end");
      if (errors == 0) begin
        $display("TEST PASSED");
      end else begin
        $display("TEST FAILED: %0d errors", errors);
      end
      $finish;
    end

    // Random passes, delays and back-pressure
    phase = PHASE_RANDOM;
    $display("ktx test: random passes in every INT8 mode");
    ready_prob = 60;
    gap_prob = 30;
    swap_delay_max = 20;
    plan_random(60);
    run_until_drained(60000);

    // Hold the sums for a long time while weights keep loading
    $display("cycle %0d: sums held back while sets keep loading", cycle);
    ready_prob = 0;
    swap_delay_max = 3;
    plan_accumulation(MODE_CONV1, 1);
    plan_accumulation(MODE_WINO2, 1);
    plan_accumulation(MODE_CONV1, 1);
    plan_accumulation(MODE_CONV1, 2);
    plan_accumulation(MODE_WINO2, 2);
    plan_accumulation(MODE_DW, 9);
    for (int n = 0; n < 600; n++) step();
    ready_prob = 100;
    run_until_drained(20000);

    // Clear while idle with a set waiting for the array
    $display("cycle %0d: clear with a full set and sums waiting", cycle);
    ready_prob = 0;
    swap_delay_max = 1000000;
    plan_accumulation(MODE_WINO2, 3);
    plan_accumulation(MODE_CONV1, 1);
    for (int n = 0; n < 300; n++) step();
    while (!idle) step();
    do_clear = 1'b1;
    forget_all();
    step();
    step();
    if (kset_full || wsum_valid || !idle) fail("clear left a set or sums behind");
    ready_prob = 60;
    swap_delay_max = 20;
    plan_random(10);
    run_until_drained(20000);

    // Reset in the middle of traffic, then a request in the first cycle after it
    $display("cycle %0d: reset in traffic", cycle);
    plan_random(10);
    for (int n = 0; n < 40 + $urandom_range(80); n++) step();
    hold_reset = 1'b1;
    forget_all();
    repeat (1 + $urandom_range(3)) step();
    hold_reset = 1'b0;
    plan_random(10);
    run_until_drained(20000);

    // Load stride-2 sets on blocks of -128, of 127 and of both mixed
    $display("cycle %0d: stride-2 sets at weights of -128 and 127", cycle);
    begin
      int half;
      int word;
      half = $urandom_range(1);
      word = $urandom_range(WBUF_HALF_WORDS - 1);
      fill_extreme(half, word, 3);
      plan_phases(3, word, half, 8'hFF);
      plan_phases(1, word, half, 8'hFF);
      plan_phases(1, word + 18, half, 8'hFF);
      plan_phases(1, word + 36, half, 8'h5A);
      run_until_drained(20000);
    end

    // Back-to-back F(2x2) sets against the swap budget
    phase = PHASE_THROUGHPUT;
    $display("cycle %0d: back-to-back sets, swap as soon as each is full", cycle);
    ready_prob = 100;
    gap_prob = 0;
    swap_delay_max = 0;
    tp_start_cycle = cycle;
    tp_start_sets = sets_checked;
    for (int n = 0; n < 40; n++) plan_accumulation(MODE_WINO2, 1 + $urandom_range(7));
    run_until_drained(20000);
    $display(
        "cycle %0d: %0d F(2x2) sets in %0d cycles, worst swap to full %0d cycles over %0d sets",
        cycle, sets_checked - tp_start_sets, cycle - tp_start_cycle, budget_worst, budget_samples);
    budget_samples = 0;
    budget_worst   = 0;
    tp_start_cycle = cycle;
    tp_start_sets  = sets_checked;
    for (int n = 0; n < 20; n++) plan_accumulation(MODE_DIRECT, 9);
    run_until_drained(20000);
    $display("cycle %0d: %0d direct sets in %0d cycles, worst swap to full %0d cycles", cycle,
             sets_checked - tp_start_sets, cycle - tp_start_cycle, budget_worst);
    budget_samples = 0;
    budget_worst   = 0;
    tp_start_cycle = cycle;
    tp_start_sets  = sets_checked;
    for (int n = 0; n < 30; n++) plan_phases(1 + $urandom_range(2));
    run_until_drained(20000);
    $display(
        "cycle %0d: %0d stride-2 F(2x2) sets in %0d cycles, worst swap to full %0d cycles over %0d sets",
        cycle, sets_checked - tp_start_sets, cycle - tp_start_cycle, budget_worst, budget_samples);
    if (budget_samples < 100) fail("too few stride-2 budget samples");

    for (int n = 0; n < 20; n++) step();
    $display("ktx test: %0d passes, %0d sets and %0d sums checked", passes_accepted, sets_checked,
             sums_checked);
    $display("ktx test: sets by mode: direct %0d, F(2x2) %0d, depthwise %0d, 1x1 %0d, matmul %0d",
             mode_count[MODE_DIRECT], mode_count[MODE_WINO2], mode_count[MODE_DW],
             mode_count[MODE_CONV1], mode_count[MODE_MATMUL]);
    $display(
        "ktx test: %0d stride-2 sets (phases %0d %0d %0d %0d), %0d sums closed, weights from %0d to %0d",
        phase_sets, phase_count[0], phase_count[1], phase_count[2], phase_count[3], phase_sums,
        phase_min, phase_max);
    if ((phase_sets < 100) || (phase_sums < 20) || (phase_min != -PHASE_MAX) || (phase_max < 508)) begin
      fail("too few stride-2 sets or sums, or the extreme weights were not reached");
    end
    if ((sets_checked < 200) || (sums_checked < 50) || (budget_samples < 100)) begin
      fail("too few sets, sums or budget samples were checked");
    end
    for (int m = 0; m < 6; m++) begin
      if ((m != int'(MODE_WINO4)) && (mode_count[m] < 5)) fail($sformatf("mode %0d barely run", m));
    end
    if (idle !== 1'b1) fail("unit not idle at the end");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
