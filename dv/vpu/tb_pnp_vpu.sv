// Post-processing testbench

module tb_pnp_vpu;
  import pnp_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 1_000_000;
  localparam int unsigned SLOT_WORDS = 4096;

  typedef logic signed [127:0] wide_t;
  typedef logic [LANES-1:0][7:0] pixel_t;

  typedef struct {
    int x;
    int y;
  } tile_t;

  logic clk;
  logic rst_n;
  logic drain_valid;
  drain_t drain;
  logic drain_ready;
  logic wsum_valid;
  logic wsum_buf;
  wsums_t wsum;
  logic wsum_ready;
  logic pbr_valid;
  pbuf_addr_t pbr_addr;
  pbuf_word_t pbr_rdata;
  logic pbr_rvalid;
  logic [VPU_WR_PORTS-1:0] spw_valid;
  spad_addr_t [VPU_WR_PORTS-1:0] spw_addr;
  spad_word_t [VPU_WR_PORTS-1:0] spw_data;
  logic [VPU_WR_PORTS-1:0] spw_gnt;
  logic [VPU_RD_PORTS-1:0] spr_valid;
  spad_addr_t [VPU_RD_PORTS-1:0] spr_addr;
  logic [VPU_RD_PORTS-1:0] spr_gnt;
  spad_word_t [VPU_RD_PORTS-1:0] spr_rdata;
  logic [VPU_RD_PORTS-1:0] spr_rvalid;
  logic job_done_valid;
  job_t job_done;
  logic clear;
  logic idle;

  int errors = 0;
  longint cycle = 0;
  int jobs;
  int gap_pct;
  int wgnt_pct;
  int rgnt_pct;
  int extreme_pct;
  int sat3_pct;
  int sat3_high = 0;
  int sat3_low = 0;
  int sat3_high_seen = 0;
  int sat3_low_seen = 0;
  int sat3_high_edge = 0;
  int sat3_low_edge = 0;
  bit full_batches;
  int clear_every;
  int fp16_pct;
  int fp16_jobs = 0;
  int fp16_words = 0;
  int fp16_class[6] = '{default: 0};
  int fp16_act[4] = '{default: 0};
  int fp16_pool[3] = '{default: 0};
  int fp16_res = 0;
  int s2_pct;
  int sparse_pct;
  int sparse_jobs = 0;
  int sparse_kind[14] = '{default: 0};
  int sparse_act[4] = '{default: 0};
  int sparse_pool[3] = '{default: 0};
  int sparse_after[2] = '{default: 0};
  int last_kind = -1;
  int s2_kind[9] = '{default: 0};
  int s2_held_tiles = 0;
  int s2_padded_words = 0;
  int s2_beat_index = 0;
  longint s2_span_start = 0;
  longint s2_span_cycles = 0;
  longint s2_span_beats = 0;
  bit s2_rate_ok;
  int run_seed;
  string vector_dir;
  int words_written = 0;
  int jobs_done = 0;
  int done_idx = 0;
  int jobs_made = 0;
  int resets_done = 0;
  longint offered_cycles = 0;
  longint accepted_beats = 0;
  bit traffic_on = 1'b0;
  int min_switches;
  bit alternate;
  bit leaky_res;
  int min_adjacent;
  int adjacent_changes = 0;
  int fp16_changes = 0;
  longint fewest_change_cycles = 0;
  logic [31:0] last_fp_leaky = '0;
  logic [31:0] last_fp_res_scale = '0;
  int last_write_job = 0;
  int first_beats = 0;
  int format_switches = 0;
  int switches_in_flight = 0;
  bit job_fp16[int];

  // Reference state
  pbuf_word_t pbuf[2**PBUF_AW];
  spad_word_t expect_word[int];
  spad_word_t expect_care[int];
  int expect_job[int];
  bit written[int];
  int words_per_job[int];
  int written_per_job[int];
  job_t done_q[$];
  drain_t beat_q[$];
  logic [WSUM_W*LANES:0] wsum_q[$];

  pnp_vpu u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_drain_valid(drain_valid),
      .i_drain(drain),
      .o_drain_ready(drain_ready),
      .i_wsum_valid(wsum_valid),
      .i_wsum_buf(wsum_buf),
      .i_wsum(wsum),
      .o_wsum_ready(wsum_ready),
      .o_pbr_valid(pbr_valid),
      .o_pbr_addr(pbr_addr),
      .i_pbr_rdata(pbr_rdata),
      .i_pbr_rvalid(pbr_rvalid),
      .o_spw_valid(spw_valid),
      .o_spw_addr(spw_addr),
      .o_spw_data(spw_data),
      .i_spw_gnt(spw_gnt),
      .o_spr_valid(spr_valid),
      .o_spr_addr(spr_addr),
      .i_spr_gnt(spr_gnt),
      .i_spr_rdata(spr_rdata),
      .i_spr_rvalid(spr_rvalid),
      .o_job_done_valid(job_done_valid),
      .o_job_done(job_done),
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
      $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
      $finish;
    end
  end

  // Report a failed check
  function automatic void fail(input string what);
    $display("TEST FAILED: %s", what);
    errors++;
  endfunction

  // Pick max, average or no pooling
  function automatic pool_e pick_pool();
    case ($urandom_range(
        3
    ))
      0: return POOL_MAX;
      1: return POOL_AVG;
      default: return POOL_NONE;
    endcase
  endfunction

  // Place the output plane, residual region and parameters
  function automatic void place_planes(ref job_t j, input int n);
    j.out_region.plane_pitch = 16'($urandom_range(0, 512));
    j.out_plane = 11'($urandom_range(0, 3));
    j.res_region.base = spad_addr_t'($urandom);
    j.res_region.row_pitch = 16'($urandom);
    j.res_region.plane_pitch = 16'($urandom);
    j.res_plane = 11'($urandom);
    j.par_half = 1'(n % 2);
    j.par_word = 7'(4 * ((n / 2) % 32));
  endfunction

  // Residual words: a fixed function of the address
  function automatic spad_word_t res_word(spad_addr_t addr);
    spad_word_t w;
    logic [31:0] h;
    h = {16'h9e37, addr} * 32'h85eb_ca6b;
    for (int i = 0; i < 4; i++) begin
      h = (h ^ (h >> 13)) * 32'hc2b2_ae35 + 32'(i);
      w[32*i+:32] = h;
    end
    return w;
  endfunction

  // Arithmetic of the specification, in wide integers
  function automatic wide_t clamp(wide_t v, int bits);
    wide_t hi;
    wide_t lo;
    hi = (wide_t'(1) <<< (bits - 1)) - 1;
    lo = -(wide_t'(1) <<< (bits - 1));
    if (v > hi) return hi;
    if (v < lo) return lo;
    return v;
  endfunction

  function automatic wide_t round_shift(wide_t v, int s);
    wide_t r;
    r = (s > 0) ? (wide_t'(1) <<< (s - 1)) : wide_t'(0);
    return (v + r) >>> s;
  endfunction

  // Steps 4 to 6 from the step-3 result, before the final clamp to INT8
  function automatic wide_t model_tail(post_cfg_t post, wide_t y_in, logic signed [7:0] res);
    wide_t y;
    wide_t r;
    y = y_in;
    if (post.res_en) begin
      r = (wide_t'(res) - wide_t'(post.zp_res)) * wide_t'(post.res_mult);
      y = clamp(y + round_shift(r, int'(post.res_shift)), 32);
    end
    case (post.act)
      ACT_RELU: if (y < 0) y = 0;
      ACT_RELU6: begin
        if (y < 0) y = 0;
        if (y > wide_t'(post.relu6_max)) y = wide_t'(post.relu6_max);
      end
      ACT_LEAKY: begin
        if (y < 0) y = clamp(round_shift(y * wide_t'(post.leaky_mult), int'(post.leaky_shift)), 32);
      end
      default:  ;
    endcase
    return y + wide_t'(post.zp_out);
  endfunction

  function automatic logic [7:0] model_q(job_t j, logic signed [ACC_W-1:0] acc, wsum_t ws,
                                         logic signed [31:0] bias, logic signed [31:0] mult,
                                         int shift, logic signed [7:0] res, int lane);
    wide_t t;
    wide_t product;
    wide_t y;
    wide_t q;
    wide_t neighbour;
    logic  stored;
    logic  seen;
    logic  edge_seen;
    if (j.sparse) begin
      // Sparse layers: four times the correction term and two more places of shift
      t = wide_t'(acc) - 4 * wide_t'(j.post.zp_in) * wide_t'(ws) + 4 * wide_t'(bias);
      t = clamp(t, 32);
      product = round_shift(t * wide_t'(mult), shift + 2);
    end else begin
      t = wide_t'(acc) - wide_t'(j.post.zp_in) * wide_t'(ws) + wide_t'(bias);
      t = clamp(t, 32);
      product = round_shift(t * wide_t'(mult), shift);
    end
    y = clamp(product, 32);
    q = clamp(model_tail(j.post, y, res), 8);

    // Count step-3 clamps whose stored byte would change without the clamp, or with an edge off by one
    if (product != y) begin
      neighbour = (product > y) ? y + 1 : y - 1;
      stored = j.out_mask[lane] && j.post.pool == POOL_NONE;
      seen = stored && q != clamp(model_tail(j.post, product, res), 8);
      edge_seen = stored && q != clamp(model_tail(j.post, neighbour, res), 8);
      if (product > y) begin
        sat3_high++;
        sat3_high_seen += int'(seen);
        sat3_high_edge += int'(edge_seen);
      end else begin
        sat3_low++;
        sat3_low_seen += int'(seen);
        sat3_low_edge += int'(edge_seen);
      end
    end
    return j.out_mask[lane] ? 8'(q) : 8'd0;
  endfunction

  function automatic logic [7:0] pool_byte(logic [7:0] a, logic [7:0] b, logic [7:0] c,
                                           logic [7:0] d, pool_e kind);
    int v [4];
    int m;
    v = '{int'($signed(a)), int'($signed(b)), int'($signed(c)), int'($signed(d))};
    if (kind == POOL_AVG) return 8'((v[0] + v[1] + v[2] + v[3] + 2) >>> 2);
    m = v[0];
    foreach (v[i]) if (v[i] > m) m = v[i];
    return 8'(m);
  endfunction

  function automatic logic signed [31:0] pick32(int extreme, int lo_bits);
    case ($urandom_range(
        extreme ? 5 : 0
    ))
      1: return 32'sh7fff_ffff;
      2: return -32'sh8000_0000;
      3: return 32'sd0;
      4: return 32'($urandom);
      5: return 32'sd1;
      default: return $signed(32'($urandom)) >>> (32 - lo_bits);
    endcase
  endfunction

  function automatic int pick_shift(int extreme, int lo, int hi);
    case ($urandom_range(
        extreme ? 3 : 0
    ))
      1: return 0;
      2: return 63;
      3: return $urandom_range(63);
      default: return $urandom_range(lo, hi);
    endcase
  endfunction

  // Accumulator that puts t near the int32 edges, so that t * mult >>> shift leaves the int32 range.
  // A nonzero direction forces a clamp on that side.
  function automatic acc_t sat3_acc(logic signed [7:0] zp_in, wsum_t ws, logic signed [31:0] bias,
                                    logic signed [31:0] mult, int shift, int direction,
                                    logic sparse);
    wide_t t;
    wide_t sign;
    sign = ($urandom_range(1) != 0) ? wide_t'(1) : wide_t'(-1);
    if (direction != 0) sign = (direction > 0) == (mult > 0) ? wide_t'(1) : wide_t'(-1);
    case ((direction != 0) ? 0 : $urandom_range(
        9
    ))
      0, 1, 2, 3, 4, 5: t = sign * ((wide_t'(1) <<< 31) - wide_t'($urandom_range(0, 1 << 24)));
      6, 7: t = sign * ((wide_t'(1) <<< shift) + wide_t'($urandom_range(0, 1 << shift)));
      8: t = sign * wide_t'($urandom_range(0, 1 << shift));
      default: t = sign * (wide_t'(1) <<< 33);
    endcase
    if (sparse) return acc_t'(t - 4 * wide_t'(bias) + 4 * wide_t'(zp_in) * wide_t'(ws));
    return acc_t'(t - wide_t'(bias) + wide_t'(zp_in) * wide_t'(ws));
  endfunction

  // Weight sum of a sparse set's position (1, 1), at most 2^23 in magnitude
  function automatic wsum_t pick_wsum_sparse(int extreme);
    case ($urandom_range(
        extreme ? 4 : 0
    ))
      1: return wsum_t'(1 << 23);
      2: return -wsum_t'(1 << 23);
      3: return wsum_t'(0);
      4: return wsum_t'($urandom_range(0, 1 << 24)) - wsum_t'(1 << 23);
      default: return wsum_t'($signed(32'($urandom)) >>> 14);
    endcase
  endfunction

  function automatic job_t random_bits();
    logic [$bits(job_t)-1:0] raw;
    for (int i = 0; i < $bits(job_t); i += 32) raw[i+:32] = $urandom;
    return job_t'(raw);
  endfunction

  // Tiles of one batch in the order the tiler issues them
  function automatic void make_tiles(logic quad, logic pooled, int cols, output tile_t tiles[$]);
    int rows;
    int row0;
    int col0;
    int seg;
    tiles = {};
    if (!quad && pooled) begin
      rows = full_batches ? 64 / (2 * cols) : $urandom_range(1, 64 / (2 * cols));
      row0 = 2 * $urandom_range(0, 2);
      for (int r = 0; r < rows; r++) begin
        for (int c = 0; c < cols; c++) begin
          tiles.push_back('{16 * c, row0 + 2 * r});
          tiles.push_back('{16 * c, row0 + 2 * r + 1});
        end
      end
    end else if (cols <= BATCH_MAX) begin
      rows = full_batches ? BATCH_MAX / cols : $urandom_range(1, BATCH_MAX / cols);
      row0 = $urandom_range(0, 3);
      for (int r = 0; r < rows; r++) begin
        for (int c = 0; c < cols; c++) begin
          tiles.push_back(quad ? '{2 * c, 2 * (row0 + r)} : '{16 * c, row0 + r});
        end
      end
    end else begin
      col0 = BATCH_MAX * $urandom_range(0, (cols - 1) / BATCH_MAX);
      seg  = (cols - col0 < BATCH_MAX) ? cols - col0 : BATCH_MAX;
      row0 = $urandom_range(0, 3);
      for (int c = col0; c < col0 + seg; c++) begin
        tiles.push_back('{2 * c, 2 * row0});
      end
    end
  endfunction

  // Stride-2 F(2x2) tiles of one batch: whole tile rows, or a segment of one row
  // that starts at an even tile column
  function automatic void make_tiles_s2(int cols, output tile_t tiles[$], output int rows);
    int row0;
    int col0;
    int seg;
    tiles = {};
    row0  = $urandom_range(0, 1);
    if (cols <= BATCH_MAX) begin
      rows = full_batches ? BATCH_MAX / cols : $urandom_range(1, BATCH_MAX / cols);
      for (int r = 0; r < rows; r++) begin
        for (int c = 0; c < cols; c++) tiles.push_back('{3 * c, 3 * (row0 + r)});
      end
    end else begin
      rows = 1;
      col0 = BATCH_MAX * $urandom_range(0, (cols - 1) / BATCH_MAX);
      seg  = (cols - col0 < BATCH_MAX) ? cols - col0 : BATCH_MAX;
      for (int c = col0; c < col0 + seg; c++) tiles.push_back('{3 * c, 3 * row0});
    end
  endfunction

  // FP32 operand of a chosen kind: ordinary, special, tiny or huge
  function automatic logic [31:0] pick_fp32(int kind);
    logic sign;
    sign = 1'($urandom);
    case (kind)
      0: return {sign, 8'($urandom_range(112, 142)), 23'($urandom)};
      1: return $urandom;
      2: begin
        case ($urandom_range(
            9
        ))
          0: return {sign, 31'h0};
          1: return {sign, 31'h7F800000};
          2: return 32'h7FC00000;
          3: return {sign, 8'hFF, 23'($urandom_range(1, 32'h7FFFFF))};
          4: return {sign, 31'h1};
          5: return {sign, 31'h7F7FFFFF};
          6: return {sign, 8'd102, 23'h0};
          7: return {sign, 8'd142, 23'h7FE000};
          8: return {sign, 8'd142, 23'h7FF000};
          default: return {sign, 8'd113, 23'($urandom)};
        endcase
      end
      3: return {sign, 8'($urandom_range(0, 12)), 23'($urandom)};
      4: return {sign, 8'($urandom_range(140, 254)), 23'($urandom)};
      default: return {sign, 8'($urandom_range(96, 116)), 23'($urandom)};
    endcase
  endfunction

  // Mostly ordinary values, with every other kind now and then
  function automatic logic [31:0] pick_fp32_mixed(int ordinary_pct);
    if ($urandom_range(99) < ordinary_pct) return pick_fp32(0);
    return pick_fp32($urandom_range(1, 5));
  endfunction

  // Values on the edges of the FP16 rounding, activation and sign rules
  localparam logic [31:0] EDGE_VALUES[24] = '{
      32'h00000000,
      32'h80000000,
      32'h40C00000,
      32'h40C00001,
      32'h40BFFFFF,
      32'h477FE000,
      32'h477FF000,
      32'h477FEFFF,
      32'h33800000,
      32'h33000000,
      32'h33000001,
      32'h33C00000,
      32'h7FC00000,
      32'hFFC00001,
      32'h7F800000,
      32'hFF800000,
      32'hBF800000,
      32'h38800000,
      32'h387FC000,
      32'h3F801000,
      32'h3F803000,
      32'hC0C00000,
      32'h00000001,
      32'h80400000
  };

  // One FP16 job: the reference runs on the job's pixels and writes the expected words
  task automatic make_job_fp16(int n);
    job_t j;
    tile_t tiles[$];
    int tile_w;
    int tile_h;
    int cols;
    int rows;
    int row0;
    logic pooled;
    logic direct;
    logic stride2;
    logic exact;
    logic [31:0] bias[LANES];
    logic [31:0] scale[LANES];
    int out_plane_base;
    int res_plane_base;
    int words;
    int handle;
    int status;
    int pixels;
    string in_path;
    string out_path;
    drain_t beat;

    j = random_bits();
    j.buffer = 1'(n % 2);
    j.fp16 = 1'b1;
    j.sparse = 1'b0;
    case ($urandom_range(
        5
    ))
      0: j.mode = MODE_DIRECT;
      1: j.mode = MODE_DW;
      2: j.mode = MODE_CONV1;
      3: j.mode = MODE_MATMUL;
      4: j.mode = MODE_WINO2;
      default: j.mode = MODE_WINO4;
    endcase
    if (j.mode == MODE_WINO2) j.stride2 = 1'b0;
    stride2 = s2_pct > 0 && $urandom_range(99) < s2_pct;
    if (stride2) begin
      j.mode = MODE_WINO2;
      j.stride2 = 1'b1;
    end
    direct = j.mode != MODE_WINO2 && j.mode != MODE_WINO4;
    j.post.pool = pick_pool();
    if (stride2) j.post.pool = POOL_NONE;
    pooled = j.post.pool != POOL_NONE;
    j.pool_pairs = pooled && direct;
    j.post.act = act_e'($urandom_range(3));
    j.post.res_en = $urandom_range(1);
    j.post.fp_leaky = ($urandom_range(3) == 0) ?
        pick_fp32_mixed(50) : {1'b0, 8'($urandom_range(118, 126)), 23'($urandom)};
    j.post.fp_res_scale = pick_fp32_mixed(70);

    // An exact job passes edge values through unchanged: zero bias, scale of a power of two
    exact = $urandom_range(3) == 0;
    if (exact) begin
      case ($urandom_range(
          5
      ))
        0: j.post.fp_leaky = 32'h80000000;
        1: j.post.fp_leaky = 32'hBF000000;
        2: j.post.fp_leaky = 32'h00000000;
        default: ;
      endcase
      if ($urandom_range(2) == 0) j.post.fp_res_scale = {1'($urandom), 31'h0};
    end
    j.out_mask = ($urandom_range(2) == 0) ? 8'($urandom) : 8'hff;

    // Leaky ReLU and a residual in every job, with a slope and a scale unlike the last job's
    if (leaky_res) begin
      j.post.act = ACT_LEAKY;
      j.post.res_en = 1'b1;
      while (j.post.fp_leaky == last_fp_leaky) j.post.fp_leaky = pick_fp32_mixed(50);
      while (j.post.fp_res_scale == last_fp_res_scale) j.post.fp_res_scale = pick_fp32_mixed(70);
    end
    last_fp_leaky = j.post.fp_leaky;
    last_fp_res_scale = j.post.fp_res_scale;

    // Tiles in the tiler's order
    tiles = {};
    if (direct) begin
      tile_w = 16;
      tile_h = 1;
      cols   = $urandom_range(1, pooled ? 4 : 8);
      make_tiles(1'b0, pooled, cols, tiles);
    end else if (stride2) begin
      tile_w = 3;
      tile_h = 3;
      cols   = ($urandom_range(5) == 0) ? $urandom_range(65, 80) : $urandom_range(1, 40);
      make_tiles_s2(cols, tiles, rows);
    end else if (j.mode == MODE_WINO2) begin
      tile_w = 2;
      tile_h = 2;
      cols   = ($urandom_range(5) == 0) ? $urandom_range(65, 80) : $urandom_range(1, 40);
      make_tiles(1'b1, pooled, cols, tiles);
    end else begin
      tile_w = 4;
      tile_h = 4;
      cols   = $urandom_range(1, 24);
      row0   = $urandom_range(0, 3);
      if (cols <= 16) begin
        rows = full_batches ? 16 / cols : $urandom_range(1, 16 / cols);
        for (int r = 0; r < rows; r++) begin
          for (int c = 0; c < cols; c++) tiles.push_back('{4 * c, 4 * (row0 + r)});
        end
      end else begin
        for (
            int c = 16 * $urandom_range(0, 1);
            c < cols && c < 16 * ($urandom_range(0, 1) + 1) + 16;
            c++
        ) begin
          if (tiles.size() < 16) tiles.push_back('{4 * c, 4 * row0});
        end
      end
    end
    j.tile_cols = 11'(cols);
    j.tiles = 7'(tiles.size());

    // Regions: each job writes its own 4,096-word slot
    j.out_region.base = spad_addr_t'((n % 16) * SLOT_WORDS + $urandom_range(0, 255));
    j.out_region.row_pitch = 16'(tile_w * cols / (pooled ? 2 : 1)) + 16'($urandom_range(0, 7));
    place_planes(j, n);
    out_plane_base = int'(j.out_region.base) + int'(j.out_plane) * int'(j.out_region.plane_pitch);
    res_plane_base = int'(j.res_region.base) + int'(j.res_plane) * int'(j.res_region.plane_pitch);

    // Per-channel bias and scale in the parameter records
    for (int o = 0; o < LANES; o++) begin
      bias[o] = pick_fp32_mixed(85);
      scale[o] = ($urandom_range(4) == 0) ?
          pick_fp32_mixed(40) : {1'b0, 8'($urandom_range(120, 132)), 23'($urandom)};
      if (exact) begin
        bias[o] = {1'($urandom), 31'h0};
        case ($urandom_range(
            7
        ))
          0: scale[o] = 32'hBF800000;
          1: scale[o] = {1'($urandom), 31'h0};
          default: scale[o] = 32'h3F800000;
        endcase
      end
      pbuf[{j.par_half, j.par_word+7'(o/2)}][128*(o%2)+:128] = {64'h0, scale[o], bias[o]};
    end

    // The weight-sum word of an FP16 job carries no meaning; send noise
    wsum_q.push_back({
                     j.buffer,
                     (WSUM_W * LANES)'({
                       $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
                     })
                     });

    // Beats in the FP16 drain order, written out for the reference
    in_path  = $sformatf("%s/pnp_vpu_fp16_%0d_%0d.in", vector_dir, run_seed, n);
    out_path = $sformatf("%s/pnp_vpu_fp16_%0d_%0d.out", vector_dir, run_seed, n);
    handle   = $fopen(in_path, "w");
    if (handle == 0) $fatal(1, "cannot write %s", in_path);
    $fdisplay(handle, "%0d %0d %0d %08x %08x %02x", int'(j.post.act), int'(j.post.pool),
              int'(j.post.res_en), j.post.fp_leaky, j.post.fp_res_scale, j.out_mask);
    $fdisplay(handle, "%08x %08x %08x %08x %08x %08x %08x %08x", bias[0], bias[1], bias[2],
              bias[3], bias[4], bias[5], bias[6], bias[7]);
    $fdisplay(handle, "%08x %08x %08x %08x %08x %08x %08x %08x", scale[0], scale[1], scale[2],
              scale[3], scale[4], scale[5], scale[6], scale[7]);
    pixels = tile_w * tile_h;
    foreach (tiles[t]) begin
      for (int k = 0; k < pixels; k++) begin
        int px;
        int py;
        spad_word_t rw;
        string line;
        if (direct) begin
          px = tiles[t].x + k;
          py = tiles[t].y;
        end else if (stride2) begin
          px = tiles[t].x + k % 3;
          py = tiles[t].y + k / 3;
        end else if (j.mode == MODE_WINO2) begin
          px = tiles[t].x + k % 2;
          py = tiles[t].y + k / 2;
        end else begin
          px = tiles[t].x + 2 * ((k / 4) % 2) + k % 2;
          py = tiles[t].y + 2 * (k / 8) + (k / 2) % 2;
        end
        beat = '0;
        for (int p = 0; p < DRAIN_PX; p++) begin
          for (int l = 0; l < LANES; l++) beat.data[p][l] = acc_t'({$urandom, $urandom});
        end
        beat.job = j;
        beat.quad = !direct && !stride2;
        beat.x = 13'(px);
        beat.y = 11'(py);
        beat.first = t == 0 && k == 0;
        beat.last = t == tiles.size() - 1 && k == pixels - 1;
        rw = res_word(spad_addr_t'(res_plane_base + py * int'(j.res_region.row_pitch) + px));
        line = $sformatf("%0d %0d", px, py);
        for (int l = 0; l < LANES; l++) begin
          logic [31:0] y;
          y = ($urandom_range(9) == 0) ? pick_fp32($urandom_range(1, 5)) :
              pick_fp32(($urandom_range(3) == 0) ? 5 : 0);
          if (exact && $urandom_range(1) == 0) begin
            y = EDGE_VALUES[$urandom_range(23)] ^ {1'($urandom), 31'h0};
          end
          if (!exact && $urandom_range(19) == 0) y = bias[l] ^ 32'h80000000;
          beat.data[0][l][31:0] = y;
          line = {line, $sformatf(" %08x", y)};
        end
        for (int l = 0; l < LANES; l++) line = {line, $sformatf(" %04x", rw[16*l+:16])};
        $fdisplay(handle, "%s", line);
        beat_q.push_back(beat);
      end
    end
    $fclose(handle);

    // Expected words from the reference
    status = $system($sformatf("python3 dv/vpu/fp16_post.py %s %s", in_path, out_path));
    if (status != 0) $fatal(1, "FP16 reference exited with %0d", status);
    handle = $fopen(out_path, "r");
    if (handle == 0) $fatal(1, "cannot read %s", out_path);
    words = 0;
    while (!$feof(
        handle
    )) begin
      int ox;
      int oy;
      logic [15:0] h[LANES];
      int key;
      status = $fscanf(
          handle,
          "%d %d %h %h %h %h %h %h %h %h\n",
          ox,
          oy,
          h[0],
          h[1],
          h[2],
          h[3],
          h[4],
          h[5],
          h[6],
          h[7]
      );
      if (status != 10) break;
      key = (out_plane_base + oy * int'(j.out_region.row_pitch) + ox) % 65536;

      // Count the expected lanes by kind: NaN, infinity, -0, +0 in a kept lane, subnormal, overflow edge
      for (int l = 0; l < LANES; l++) begin
        if (h[l] == 16'h7E00) fp16_class[0]++;
        else if (h[l][14:0] == 15'h7C00) fp16_class[1]++;
        else if (h[l] == 16'h8000) fp16_class[2]++;
        else if (h[l] == 16'h0000 && j.out_mask[l]) fp16_class[3]++;
        else if (h[l][14:10] == 5'd0) fp16_class[4]++;
        else if (h[l][14:0] == 15'h7BFF) fp16_class[5]++;
      end
      expect_word[key] = {h[7], h[6], h[5], h[4], h[3], h[2], h[1], h[0]};
      expect_job[key]  = n;
      written.delete(key);
      words++;
    end
    $fclose(handle);
    if (!$test$plusargs("keep_vectors"))
      void'($system($sformatf("rm -f %s %s", in_path, out_path)));
    if (words != tiles.size() * pixels / (pooled ? 4 : 1))
      fail($sformatf("reference gave %0d words for job %0d", words, n));
    words_per_job[n] = words;
    jobs_made = n + 1;
    written_per_job[n] = 0;
    fp16_jobs++;
    fp16_words += words;
    fp16_act[int'(j.post.act)]++;
    fp16_pool[int'(j.post.pool)]++;
    fp16_res += int'(j.post.res_en);
    if (stride2 && j.post.res_en) s2_kind[8]++;
    else if (stride2) s2_kind[7]++;
    job_fp16[n] = 1'b1;
    if (last_kind == 2) sparse_after[1]++;
    last_kind = 1;
    done_q.push_back(j);
  endtask

  // One job: parameters, weight sums, beats and the words it must write
  task automatic make_job(int n);
    job_t j;
    tile_t tiles[$];
    logic quad;
    logic stride2;
    logic strip;
    int strip_tiles;
    int rows;
    logic pooled;
    logic extreme;
    logic sat3;
    logic sparse;
    logic edge_job;
    int direction;
    int cols;
    wsum_t ws[LANES];
    logic signed [31:0] bias[LANES];
    logic signed [31:0] mult[LANES];
    int shift[LANES];
    pixel_t q[int];
    pixel_t pq[int];
    int out_plane_base;
    int res_plane_base;
    int words;
    drain_t beat;
    int key;

    sat3 = $urandom_range(99) < sat3_pct;
    edge_job = 1'b0;
    extreme = !sat3 && $urandom_range(99) < extreme_pct;
    j = random_bits();
    j.buffer = 1'(n % 2);
    j.fp16 = 1'b0;
    quad = $urandom_range(2) == 0;
    stride2 = s2_pct > 0 && $urandom_range(99) < s2_pct;
    if (stride2) quad = 1'b0;

    // Sparse jobs come only from stride-1 F(2x2) layers
    sparse = sparse_pct > 0 && !stride2 && $urandom_range(99) < sparse_pct;
    if (sparse) quad = 1'b1;
    j.sparse = sparse;
    case ($urandom_range(
        4
    ))
      0: j.mode = MODE_DIRECT;
      1: j.mode = MODE_DW;
      2: j.mode = MODE_CONV1;
      3: j.mode = MODE_MATMUL;
      default: j.mode = MODE_DIRECT;
    endcase
    if (quad) j.mode = MODE_WINO2;
    if (quad) j.stride2 = 1'b0;
    if (stride2) begin
      j.mode = MODE_WINO2;
      j.stride2 = 1'b1;
    end
    j.post.pool = pick_pool();
    if (stride2) j.post.pool = POOL_NONE;
    pooled = j.post.pool != POOL_NONE;
    j.pool_pairs = pooled && !quad;
    j.post.act = act_e'($urandom_range(3));
    j.post.res_en = $urandom_range(1);
    j.post.zp_in = 8'($urandom);
    j.post.zp_out = 8'($urandom);
    j.post.zp_res = 8'($urandom);
    j.post.res_mult = pick32(extreme, 31);
    j.post.res_shift = 6'(pick_shift(extreme, 30, 40));
    j.post.leaky_mult = 16'($urandom);
    j.post.leaky_shift = 6'(extreme ? $urandom_range(63) : $urandom_range(0, 16));
    j.post.relu6_max = extreme ? 16'($urandom) : 16'($urandom_range(0, 127));
    j.out_mask = ($urandom_range(2) == 0) ? 8'($urandom) : 8'hff;

    // Step-3 saturation job: no pooling, every lane stored, and a leaky slope or a
    // residual of one multiplier step, which bring a clamped value back into the INT8 range
    if (sat3) begin
      j.post.pool = POOL_NONE;
      pooled = 1'b0;
      j.pool_pairs = 1'b0;
      j.out_mask = 8'hff;
      j.post.act = ($urandom_range(1) != 0) ? ACT_LEAKY : act_e'($urandom_range(2));
      j.post.leaky_mult = 16'($urandom_range(1024, 32767));
      j.post.leaky_shift = 6'(25 + $clog2(int'(j.post.leaky_mult)));
      j.post.res_mult = ($urandom_range(1) != 0) ? 32'sh7fff_ffff : -32'sh8000_0000;
      j.post.res_shift = 6'd0;

      // Show the exact clamp value: a residual of one full multiplier step cancels it
      edge_job = $urandom_range(1) != 0;
      if (edge_job) begin
        j.post.res_en = 1'b1;
        j.post.act = ACT_NONE;
      end
    end
    strip = 1'b0;
    strip_tiles = 0;
    if (quad || stride2) begin
      cols = ($urandom_range(5) == 0) ? $urandom_range(65, 80) : $urandom_range(1, 40);
    end else begin
      cols = $urandom_range(1, pooled ? 4 : 8);
    end
    j.tile_cols = 11'(cols);
    if (stride2) begin
      make_tiles_s2(cols, tiles, rows);

      // The last strip of a layer: fewer tile columns than the even strip width
      strip = $urandom_range(2) == 0;
      strip_tiles = 2 * ((cols + 2 + $urandom_range(0, 3)) / 2);
    end else begin
      make_tiles(quad, pooled, cols, tiles);
    end
    j.tiles = 7'(tiles.size());

    // Regions: each job writes its own 4,096-word slot
    j.out_region.base = spad_addr_t'((n % 16) * SLOT_WORDS + $urandom_range(0, 255));
    j.out_region.row_pitch = 16'(quad ? cols : 8 * cols) + 16'($urandom_range(0, 7));
    if (stride2) begin
      j.out_region.row_pitch = strip ? 16'(3 * strip_tiles / 2) :
          16'((3 * cols + 1) / 2 + $urandom_range(0, 7));
    end
    place_planes(j, n);

    // Per-channel parameters and weight sums
    for (int o = 0; o < LANES; o++) begin
      ws[o] = wsum_t'($urandom);
      if (!extreme) ws[o] = wsum_t'($signed(ws[o]) >>> 8);
      bias[o]  = pick32(extreme, 20);
      mult[o]  = extreme ? pick32(1, 31) : 32'($urandom_range(32'h2000_0000, 32'h7fff_ffff));
      shift[o] = pick_shift(extreme, 38, 50);
      if (sparse) begin
        ws[o] = pick_wsum_sparse(extreme);
        if (extreme && $urandom_range(3) == 0) shift[o] = 1;
        if (extreme && $urandom_range(3) == 0) shift[o] = 62;
      end
      if (sat3) begin
        ws[o] = wsum_t'($signed(ws[o]) >>> 14);
        case ($urandom_range(
            3
        ))
          0: mult[o] = 32'sh7fff_ffff;
          1: mult[o] = -32'sh8000_0000;
          2: mult[o] = 32'sh7fff_ffff - 32'($urandom_range(0, 1 << 20));
          default: mult[o] = -32'sh8000_0000 + 32'($urandom_range(0, 1 << 20));
        endcase
        shift[o] = $urandom_range(0, 12);
      end
      pbuf[{
        j.par_half, j.par_word+7'(o/2)
      }][128*(o%2)+:128] = {
        58'h0, 6'(shift[o]), mult[o], bias[o]
      };
    end
    wsum_q.push_back({j.buffer, ws[7], ws[6], ws[5], ws[4], ws[3], ws[2], ws[1], ws[0]});

    // Count the sparse parameter edges and the jobs a sparse job follows
    if (sparse) begin
      sparse_jobs++;
      for (int o = 0; o < LANES; o++) begin
        sparse_kind[0] += int'(shift[o] == 0);
        sparse_kind[1] += int'(shift[o] == 1);
        sparse_kind[2] += int'(shift[o] == 63);
        sparse_kind[3] += int'(mult[o] == 32'sh7fff_ffff);
        sparse_kind[4] += int'(mult[o] == -32'sh8000_0000);
        sparse_kind[5] += int'(bias[o] == 32'sh7fff_ffff);
        sparse_kind[6] += int'(bias[o] == -32'sh8000_0000);
        sparse_kind[7] += int'(ws[o] == wsum_t'(1 << 23));
        sparse_kind[8] += int'(ws[o] == -wsum_t'(1 << 23));
      end
      sparse_kind[9] += int'(j.post.res_en);
      sparse_kind[10] += int'(!j.post.res_en);
      sparse_kind[11] += int'(sat3);
      sparse_kind[12] += int'(extreme);
      sparse_kind[13] += int'(shift[0] == 62);
      sparse_act[int'(j.post.act)]++;
      sparse_pool[(j.post.pool==POOL_NONE)?0 : (j.post.pool==POOL_MAX)?1 : 2]++;
      if (last_kind == 0) sparse_after[0]++;
      if (last_kind == 1) sparse_after[1]++;
    end
    last_kind = sparse ? 2 : 0;

    // Beats and the reference output pixels
    out_plane_base = int'(j.out_region.base) + int'(j.out_plane) * int'(j.out_region.plane_pitch);
    res_plane_base = int'(j.res_region.base) + int'(j.res_plane) * int'(j.res_region.plane_pitch);
    foreach (tiles[t]) begin
      for (int k = 0; k < (quad ? 1 : stride2 ? 3 : 4); k++) begin
        beat = '0;
        beat.job = j;
        beat.quad = quad;
        beat.x = 13'(stride2 ? tiles[t].x : tiles[t].x + 4 * k);
        beat.y = 11'(stride2 ? tiles[t].y + k : tiles[t].y);
        beat.first = t == 0 && k == 0;
        beat.last = t == tiles.size() - 1 && (quad || k == (stride2 ? 2 : 3));
        for (int p = 0; p < (stride2 ? 3 : DRAIN_PX); p++) begin
          int px;
          int py;
          spad_word_t rw;
          px = quad ? tiles[t].x + p % 2 : stride2 ? tiles[t].x + p : tiles[t].x + 4 * k + p;
          py = quad ? tiles[t].y + p / 2 : stride2 ? tiles[t].y + k : tiles[t].y;
          rw = res_word(spad_addr_t'(res_plane_base + py * int'(j.res_region.row_pitch) + px / 2));
          for (int l = 0; l < LANES; l++) begin
            logic signed [ACC_W-1:0] a;
            a = extreme ? acc_t'({$urandom, $urandom}) : acc_t'($signed(32'($urandom)) >>> 10);
            if (extreme && $urandom_range(7) == 0)
              a = $urandom_range(1) ? acc_t'(36'h7_ffff_ffff) : acc_t'(36'h8_0000_0000);
            direction = 0;
            if (edge_job) begin
              // Residual steps of -1 or +1 cancel a high or a low clamp
              automatic
              int
              step = (int'($signed(
                  rw[64*(px%2)+8*l+:8]
              )) - int'(j.post.zp_res)) * ((j.post.res_mult > 0) ? 1 : -1);
              if (step == -1) direction = 1;
              if (step == 1) direction = -1;
            end
            if (sat3)
              a = sat3_acc(
                  j.post.zp_in,
                  ws[l],
                  bias[l],
                  mult[l],
                  sparse ? shift[l] + 2 : shift[l],
                  direction,
                  sparse
              );
            beat.data[p][l] = a;
            q[px*4096+py][l] =
                model_q(j, a, ws[l], bias[l], mult[l], shift[l], rw[64*(px%2)+8*l+:8], l);
          end
        end
        beat_q.push_back(beat);
      end
    end

    // Expected words. A stride-2 word pairs pixels 2k and 2k + 1 of a row across
    // tiles; the row's last pixel at an even column leaves the upper half free.
    words = 0;
    if (stride2) begin
      foreach (q[key0]) begin
        int px = key0 / 4096;
        int py = key0 % 4096;
        if (px % 2 == 0) begin
          key = (out_plane_base + py * int'(j.out_region.row_pitch) + px / 2) % 65536;
          if (q.exists(key0 + 4096)) begin
            expect_word[key] = {q[key0+4096], q[key0]};
            expect_care.delete(key);
          end else if (px == 3 * cols - 1) begin
            expect_word[key] = {64'h0, q[key0]};
            expect_care[key] = {64'h0, {64{1'b1}}};
            s2_padded_words++;
          end else fail($sformatf("generator left stride-2 pixel %0d,%0d unpaired", px, py));
          written.delete(key);
          expect_job[key] = n;
          words++;
        end else if (!q.exists(key0 - 4096))
          fail($sformatf("generator left stride-2 pixel %0d,%0d unpaired", px, py));
      end

      // Kinds: even and odd tile counts, several tile rows, a row segment, a
      // strip, a residual, tiles at odd columns
      if (cols % 2 == 0) s2_kind[0]++;
      else s2_kind[1]++;
      if (rows > 1) s2_kind[2]++;
      if (cols > BATCH_MAX) s2_kind[3]++;
      if (strip) s2_kind[4]++;
      if (j.post.res_en) s2_kind[5]++;
      foreach (tiles[t]) begin
        if ((tiles[t].x / 3) % 2 == 1) s2_held_tiles++;
      end
      s2_kind[6]++;
    end else if (!pooled) begin
      foreach (q[key0]) begin
        int px = key0 / 4096;
        int py = key0 % 4096;
        if (px % 2 == 0) begin
          key = (out_plane_base + py * int'(j.out_region.row_pitch) + px / 2) % 65536;
          expect_word[key] = {q[key0+4096], q[key0]};
          written.delete(key);
          expect_job[key] = n;
          words++;
        end
      end
    end else begin
      foreach (q[key0]) begin
        int px = key0 / 4096;
        int py = key0 % 4096;
        if (px % 2 == 0 && py % 2 == 0) begin
          for (int l = 0; l < LANES; l++) begin
            pq[(px/2)*4096+py/2][l] =
                pool_byte(q[key0][l], q[key0+4096][l], q[key0+1][l], q[key0+4097][l], j.post.pool);
          end
        end
      end
      foreach (pq[key0]) begin
        int px = key0 / 4096;
        int py = key0 % 4096;
        if (px % 2 == 0) begin
          key = (out_plane_base + py * int'(j.out_region.row_pitch) + px / 2) % 65536;
          if (pq.exists(key0 + 4096)) begin
            expect_word[key] = {pq[key0+4096], pq[key0]};
          end else if (quad && px == cols - 1) begin
            expect_word[key] = {64'h0, pq[key0]};
          end else fail($sformatf("generator left pooled pixel %0d,%0d unpaired", px, py));
          expect_job[key] = n;
          written.delete(key);
          words++;
        end
      end
    end
    words_per_job[n] = words;
    jobs_made = n + 1;
    written_per_job[n] = 0;
    job_fp16[n] = 1'b0;
    done_q.push_back(j);
  endtask

  // Present beats in order with random gaps
  initial begin
    drain_valid = 1'b0;
    drain = '0;
    forever begin
      @(posedge clk);
      if (!traffic_on) begin
        drain_valid <= 1'b0;
      end else if (drain_valid && drain_ready) begin
        drain_valid <= 1'b0;
        void'(beat_q.pop_front());
      end
      if (traffic_on && (!drain_valid || drain_ready) && beat_q.size() > 0 && $urandom_range(
              99
          ) >= gap_pct) begin
        drain_valid <= 1'b1;
        drain <= beat_q[0];
      end
    end
  end

  // Present weight sums in job order
  initial begin
    wsum_valid = 1'b0;
    wsum_buf = 1'b0;
    wsum = '0;
    forever begin
      @(posedge clk);
      if (!traffic_on) begin
        wsum_valid <= 1'b0;
      end else if (wsum_valid && wsum_ready) begin
        wsum_valid <= 1'b0;
        void'(wsum_q.pop_front());
      end else if (!wsum_valid && wsum_q.size() > 0 && $urandom_range(99) >= gap_pct) begin
        wsum_valid <= 1'b1;
        wsum_buf <= wsum_q[0][WSUM_W*LANES];
        wsum <= wsums_t'(wsum_q[0][WSUM_W*LANES-1:0]);
      end
    end
  end

  // Parameter buffer: data two cycles after the read
  logic [1:0] pbr_pipe_valid;
  pbuf_addr_t pbr_pipe_addr[2];
  always @(posedge clk) begin
    pbr_pipe_valid   <= {pbr_pipe_valid[0], rst_n && pbr_valid};
    pbr_pipe_addr[0] <= pbr_addr;
    pbr_pipe_addr[1] <= pbr_pipe_addr[0];
  end
  assign pbr_rvalid = pbr_pipe_valid[1];
  assign pbr_rdata  = pbr_rvalid ? pbuf[pbr_pipe_addr[1]] : 'x;

  // Scratchpad ports: random grants, reads answered two cycles after the grant
  logic [VPU_RD_PORTS-1:0] rd_pipe_valid[2];
  spad_addr_t [VPU_RD_PORTS-1:0] rd_pipe_addr[2];
  always_comb begin
    for (int w = 0; w < VPU_RD_PORTS; w++) begin
      spr_rvalid[w] = rd_pipe_valid[1][w];
      spr_rdata[w]  = spr_rvalid[w] ? res_word(rd_pipe_addr[1][w]) : 'x;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      spw_gnt <= '0;
      spr_gnt <= '0;
      rd_pipe_valid[0] <= '0;
      rd_pipe_valid[1] <= '0;
    end else begin
      for (int w = 0; w < VPU_WR_PORTS; w++) begin
        spw_gnt[w] <= $urandom_range(99) < wgnt_pct;
        spr_gnt[w] <= $urandom_range(99) < rgnt_pct;
      end
      rd_pipe_valid[0] <= spr_valid & spr_gnt;
      rd_pipe_addr[0]  <= spr_addr;
      rd_pipe_valid[1] <= rd_pipe_valid[0];
      rd_pipe_addr[1]  <= rd_pipe_addr[0];
    end
  end

  // Check every granted write and every finished job
  always @(posedge clk) begin
    if (rst_n) begin
      offered_cycles += drain_valid;
      accepted_beats += drain_valid && drain_ready;

      // Time stride-2 INT8 beats from the 16th of each job to its last
      if (drain_valid && drain_ready && drain.job.mode == MODE_WINO2 && drain.job.stride2 &&
          !drain.job.fp16) begin
        s2_beat_index = drain.first ? 0 : s2_beat_index + 1;
        if (s2_beat_index == 16) s2_span_start = cycle;
        if (drain.last && s2_beat_index > 16) begin
          s2_span_cycles += cycle - s2_span_start;
          s2_span_beats += s2_beat_index - 16;
        end
      end

      // Count jobs that follow one of the other format while that one is unfinished
      if (drain_valid && drain_ready && drain.first) begin
        if (first_beats > 0 && job_fp16[first_beats] != job_fp16[first_beats-1]) begin
          format_switches++;
          if (done_idx < first_beats) switches_in_flight++;
        end
        first_beats++;
      end
      for (int w = 0; w < VPU_WR_PORTS; w++) begin
        if (spw_valid[w] && spw_gnt[w]) begin
          automatic int a = int'(spw_addr[w]);
          words_written++;
          if (!expect_word.exists(a)) begin
            fail($sformatf("write to unexpected word %0d at cycle %0d", a, cycle));
          end else if (written.exists(a)) begin
            fail($sformatf("second write to word %0d at cycle %0d", a, cycle));
          end else begin
            automatic spad_word_t care = expect_care.exists(a) ? expect_care[a] : '1;
            written[a] = 1'b1;
            written_per_job[expect_job[a]]++;

            // Words leave in job order, whatever the format
            if (expect_job[a] < last_write_job)
              fail($sformatf(
                   "word %0d of job %0d written after a word of job %0d",
                   a,
                   expect_job[a],
                   last_write_job
                   ));
            last_write_job = expect_job[a];
            if ((spw_data[w] & care) !== (expect_word[a] & care)) begin
              errors++;
              if (errors < 10) begin
                $display("mismatch at word %0d (job %0d): got %h expected %h care %h", a,
                         expect_job[a], spw_data[w], expect_word[a], care);
              end
            end
            expect_care.delete(a);
          end
        end
      end
      if (job_done_valid) begin
        if (done_q.size() == 0 || job_done !== done_q[0]) begin
          fail($sformatf("unexpected job done at cycle %0d", cycle));
        end else begin
          void'(done_q.pop_front());
          if (written_per_job[done_idx] != words_per_job[done_idx])
            fail($sformatf(
                 "job %0d done after %0d of %0d words",
                 done_idx,
                 written_per_job[done_idx],
                 words_per_job[done_idx]
                 ));
        end
        jobs_done++;
        done_idx++;
        if (jobs_done % 10 == 0)
          $display("%0d jobs done, %0d words checked", jobs_done, words_written);
      end
    end
  end

  // Count FP16 job changes at the lanes' input that bring another leaky slope and
  // another residual scale: all of them, those with the new job's first beat in the
  // cycle after the old job's last, and the fewest cycles between the two
  logic issue_seen;
  logic ctx_last;
  logic fp16_last;
  logic [31:0] leaky_last;
  logic [31:0] res_scale_last;
  longint issue_cycle_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_seen <= 1'b0;
    end else if (u_dut.issue) begin
      if (issue_seen && fp16_last && u_dut.stage_job[0].fp16 && u_dut.beat.ctx != ctx_last &&
          u_dut.stage_job[0].post.fp_leaky != leaky_last &&
          u_dut.stage_job[0].post.fp_res_scale != res_scale_last) begin
        fp16_changes++;
        if (cycle - issue_cycle_last == 1) adjacent_changes++;
        if (fewest_change_cycles == 0 || cycle - issue_cycle_last < fewest_change_cycles)
          fewest_change_cycles = cycle - issue_cycle_last;
      end
      issue_seen <= 1'b1;
      ctx_last <= u_dut.beat.ctx;
      fp16_last <= u_dut.stage_job[0].fp16;
      leaky_last <= u_dut.stage_job[0].post.fp_leaky;
      res_scale_last <= u_dut.stage_job[0].post.fp_res_scale;
      issue_cycle_last <= cycle;
    end
  end

  // Reset in mid-traffic: forget the unfinished jobs and carry on
  initial begin
    int reset_at;
    int stale[$];
    if ($value$plusargs("reset_at=%d", reset_at)) begin
      while (cycle < reset_at) @(posedge clk);
      $display("reset at cycle %0d with %0d beats pending, %0d jobs done", cycle, beat_q.size(),
               jobs_done);
      rst_n <= 1'b0;
      traffic_on = 1'b0;
      repeat (3) @(posedge clk);
      foreach (expect_job[a]) begin
        if (expect_job[a] >= done_idx) stale.push_back(a);
      end
      foreach (stale[i]) begin
        expect_word.delete(stale[i]);
        expect_care.delete(stale[i]);
        expect_job.delete(stale[i]);
        written.delete(stale[i]);
      end
      beat_q = {};
      wsum_q = {};
      done_q = {};
      done_idx = jobs_made;
      first_beats = jobs_made;

      // Offer a beat in the first cycle after the reset ends
      traffic_on = 1'b1;
      @(posedge clk);
      rst_n <= 1'b1;
      resets_done++;
    end
  end

  initial begin
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 40;
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 10;
    if (!$value$plusargs("wgnt=%d", wgnt_pct)) wgnt_pct = 70;
    if (!$value$plusargs("rgnt=%d", rgnt_pct)) rgnt_pct = 70;
    if (!$value$plusargs("extreme=%d", extreme_pct)) extreme_pct = 30;
    if (!$value$plusargs("sat3=%d", sat3_pct)) sat3_pct = 0;
    full_batches = $test$plusargs("full_batches");
    if (!$value$plusargs("clear_every=%d", clear_every)) clear_every = 0;
    if (!$value$plusargs("fp16=%d", fp16_pct)) fp16_pct = 0;
    if (!$value$plusargs("s2=%d", s2_pct)) s2_pct = 0;
    if (!$value$plusargs("sparse=%d", sparse_pct)) sparse_pct = 0;
    if (!$value$plusargs("vector_dir=%s", vector_dir)) vector_dir = "/tmp";
    if (!$value$plusargs("min_switches=%d", min_switches)) min_switches = 0;
    if (!$value$plusargs("min_adjacent=%d", min_adjacent)) min_adjacent = 0;
    alternate = $test$plusargs("alternate");
    leaky_res = $test$plusargs("fp16_leaky_res");
    run_seed  = int'($urandom() & 32'h7FFFFFFF);
    $display(
        "post-processing test: %0d jobs, gaps %0d%%, write grants %0d%%, read grants %0d%%, extreme %0d%%",
        jobs, gap_pct, wgnt_pct, rgnt_pct, extreme_pct);
    rst_n = 1'b0;
    clear = 1'b0;
    repeat (4) @(posedge clk);
    traffic_on = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int n = 0; n < jobs; n++) begin
      if (clear_every > 0 && n > 0 && n % clear_every == 0) begin
        // Let the unit finish, then return it to its reset state
        while (done_q.size() > 0 || beat_q.size() > 0 || wsum_q.size() > 0) @(posedge clk);
        while (!idle) @(posedge clk);
        clear <= 1'b1;
        @(posedge clk);
        clear <= 1'b0;
        $display("cleared before job %0d", n);
      end

      // Keep at most a few jobs ahead of the unit
      while (done_q.size() > 2) @(posedge clk);
      if (alternate ? n % 2 == 1 : $urandom_range(99) < fp16_pct) make_job_fp16(n);
      else make_job(n);
    end
    while (done_q.size() > 0 || beat_q.size() > 0) @(posedge clk);
    repeat (20) @(posedge clk);

    if (!idle) fail("not idle at the end");
    if (written.size() != expect_word.size())
      fail($sformatf("%0d of %0d words written", written.size(), expect_word.size()));
    $display("%0d jobs, %0d words checked, %0d errors", jobs_done, words_written, errors);
    $display("FP16 jobs: %0d made, %0d words expected", fp16_jobs, fp16_words);
    $display(
        "  activations none, ReLU, ReLU6, leaky: %0d %0d %0d %0d; pooling none, max, average: %0d %0d %0d; with residual: %0d",
        fp16_act[0], fp16_act[1], fp16_act[2], fp16_act[3], fp16_pool[0], fp16_pool[1],
        fp16_pool[2], fp16_res);
    $display(
        "  expected lanes: NaN %0d, infinity %0d, -0 %0d, +0 %0d, subnormal %0d, largest finite %0d",
        fp16_class[0], fp16_class[1], fp16_class[2], fp16_class[3], fp16_class[4], fp16_class[5]);
    if ((fp16_pct > 0 || alternate) && fp16_jobs == 0) fail("the run made no FP16 job");
    if ($test$plusargs("fp16_kinds")) begin
      foreach (fp16_class[k]) begin
        if (fp16_class[k] == 0) fail($sformatf("no expected lane of kind %0d", k));
      end
      foreach (fp16_act[k]) begin
        if (fp16_act[k] == 0) fail($sformatf("no FP16 job with activation %0d", k));
      end
      foreach (fp16_pool[k]) begin
        if (fp16_pool[k] == 0) fail($sformatf("no FP16 job with pooling %0d", k));
      end
    end
    $display("beats accepted in %0d of %0d offered cycles", accepted_beats, offered_cycles);
    $display(
        "stride-2 jobs: INT8 %0d (even and odd tile counts %0d %0d, several tile rows %0d, row segments %0d, strips %0d, residual %0d), FP16 %0d without and %0d with residual",
        s2_kind[6], s2_kind[0], s2_kind[1], s2_kind[2], s2_kind[3], s2_kind[4], s2_kind[5],
        s2_kind[7], s2_kind[8]);
    $display("  tiles at odd columns %0d, padded words %0d", s2_held_tiles, s2_padded_words);
    $display("  INT8 beats after the 16th of a job: %0d in %0d cycles", s2_span_beats,
             s2_span_cycles);
    if (s2_pct > 0 && s2_kind[6] + s2_kind[7] + s2_kind[8] == 0)
      fail("the run made no stride-2 job");
    if ($test$plusargs("s2_kinds")) begin
      foreach (s2_kind[k]) begin
        if (s2_kind[k] == 0) fail($sformatf("no stride-2 job of kind %0d", k));
      end
      if (s2_held_tiles == 0 || s2_padded_words == 0)
        fail("no stride-2 tile at an odd column or no padded word");
    end
    $display(
        "sparse jobs: %0d; lanes at shifts 0, 1, 63: %0d %0d %0d; multipliers max, min: %0d %0d; biases max, min: %0d %0d; weight sums 2^23, -2^23: %0d %0d",
        sparse_jobs, sparse_kind[0], sparse_kind[1], sparse_kind[2], sparse_kind[3],
        sparse_kind[4], sparse_kind[5], sparse_kind[6], sparse_kind[7], sparse_kind[8]);
    $display(
        "  with and without residual %0d %0d, step-3 clamp jobs %0d; activations %0d %0d %0d %0d; pooling none, max, average %0d %0d %0d; after or before a dense INT8 job %0d, an FP16 job %0d",
        sparse_kind[9], sparse_kind[10], sparse_kind[11], sparse_act[0], sparse_act[1],
        sparse_act[2], sparse_act[3], sparse_pool[0], sparse_pool[1], sparse_pool[2],
        sparse_after[0], sparse_after[1]);
    if (sparse_pct > 0 && sparse_jobs == 0) fail("the run made no sparse job");
    if ($test$plusargs("sparse_kinds")) begin
      for (int k = 0; k < 11; k++) begin
        if (sparse_kind[k] == 0) fail($sformatf("no sparse job of kind %0d", k));
      end
      foreach (sparse_act[k]) begin
        if (sparse_act[k] == 0) fail($sformatf("no sparse job with activation %0d", k));
      end
      foreach (sparse_pool[k]) begin
        if (sparse_pool[k] == 0) fail($sformatf("no sparse job with pooling %0d", k));
      end
      if (sparse_after[0] == 0) fail("no sparse job next to a dense INT8 job");
      if (fp16_pct > 0 && sparse_after[1] == 0) fail("no sparse job next to an FP16 job");
    end
    s2_rate_ok = s2_span_beats > 0 && s2_span_beats == s2_span_cycles;
    if ($test$plusargs("s2_full_rate") && !s2_rate_ok)
      fail("stride-2 INT8 beats were not taken at one a cycle");
    $display("format changes between jobs: %0d, %0d of them while the earlier job was unfinished",
             format_switches, switches_in_flight);
    if (switches_in_flight < min_switches)
      fail($sformatf("fewer than %0d format changes with the earlier job unfinished", min_switches
           ));
    $display(
        "FP16 job changes with another slope and scale: %0d, %0d of them in consecutive cycles, fewest cycles between the jobs' beats %0d",
        fp16_changes, adjacent_changes, fewest_change_cycles);
    if (adjacent_changes < min_adjacent)
      fail($sformatf("fewer than %0d FP16 job changes between consecutive beats", min_adjacent));
    $display("step-3 clamps: %0d high, %0d low", sat3_high, sat3_low);
    $display("  bytes that differ without the clamp: %0d high, %0d low", sat3_high_seen,
             sat3_low_seen);
    $display("  bytes that differ with an edge off by one: %0d high, %0d low", sat3_high_edge,
             sat3_low_edge);
    if (sat3_pct > 0 && (sat3_high_seen == 0 || sat3_low_seen == 0 ||
                         sat3_high_edge == 0 || sat3_low_edge == 0))
      fail("the run did not show the step-3 clamp in both directions");
    if ($test$plusargs("reset_at") && resets_done == 0) fail("the run ended before its reset");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
