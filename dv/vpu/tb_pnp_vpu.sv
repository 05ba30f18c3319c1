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
  int words_written = 0;
  int jobs_done = 0;
  int done_idx = 0;
  int jobs_made = 0;
  int resets_done = 0;
  longint offered_cycles = 0;
  longint accepted_beats = 0;
  bit traffic_on = 1'b0;

  // Reference state
  pbuf_word_t pbuf[2**PBUF_AW];
  spad_word_t expect_word[int];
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
    t = wide_t'(acc) - wide_t'(j.post.zp_in) * wide_t'(ws) + wide_t'(bias);
    t = clamp(t, 32);
    product = round_shift(t * wide_t'(mult), shift);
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
                                    logic signed [31:0] mult, int shift, int direction);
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
    return acc_t'(t - wide_t'(bias) + wide_t'(zp_in) * wide_t'(ws));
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

  // One job: parameters, weight sums, beats and the words it must write
  task automatic make_job(int n);
    job_t j;
    tile_t tiles[$];
    logic quad;
    logic pooled;
    logic extreme;
    logic sat3;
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
    case ($urandom_range(
        3
    ))
      0: j.post.pool = POOL_MAX;
      1: j.post.pool = POOL_AVG;
      default: j.post.pool = POOL_NONE;
    endcase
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
    if (quad) begin
      cols = ($urandom_range(5) == 0) ? $urandom_range(65, 80) : $urandom_range(1, 40);
    end else begin
      cols = $urandom_range(1, pooled ? 4 : 8);
    end
    j.tile_cols = 11'(cols);
    make_tiles(quad, pooled, cols, tiles);
    j.tiles = 7'(tiles.size());

    // Regions: each job writes its own 4,096-word slot
    j.out_region.base = spad_addr_t'((n % 16) * SLOT_WORDS + $urandom_range(0, 255));
    j.out_region.row_pitch = 16'(quad ? cols : 8 * cols) + 16'($urandom_range(0, 7));
    j.out_region.plane_pitch = 16'($urandom_range(0, 512));
    j.out_plane = 11'($urandom_range(0, 3));
    j.res_region.base = spad_addr_t'($urandom);
    j.res_region.row_pitch = 16'($urandom);
    j.res_region.plane_pitch = 16'($urandom);
    j.res_plane = 11'($urandom);
    j.par_half = 1'(n % 2);
    j.par_word = 7'(4 * ((n / 2) % 32));

    // Per-channel parameters and weight sums
    for (int o = 0; o < LANES; o++) begin
      ws[o] = wsum_t'($urandom);
      if (!extreme) ws[o] = wsum_t'($signed(ws[o]) >>> 8);
      bias[o]  = pick32(extreme, 20);
      mult[o]  = extreme ? pick32(1, 31) : 32'($urandom_range(32'h2000_0000, 32'h7fff_ffff));
      shift[o] = pick_shift(extreme, 38, 50);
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

    // Beats and the reference output pixels
    out_plane_base = int'(j.out_region.base) + int'(j.out_plane) * int'(j.out_region.plane_pitch);
    res_plane_base = int'(j.res_region.base) + int'(j.res_plane) * int'(j.res_region.plane_pitch);
    foreach (tiles[t]) begin
      for (int k = 0; k < (quad ? 1 : 4); k++) begin
        beat = '0;
        beat.job = j;
        beat.quad = quad;
        beat.x = 13'(tiles[t].x + 4 * k);
        beat.y = 11'(tiles[t].y);
        beat.first = t == 0 && k == 0;
        beat.last = t == tiles.size() - 1 && (quad || k == 3);
        for (int p = 0; p < DRAIN_PX; p++) begin
          int px;
          int py;
          spad_word_t rw;
          px = quad ? tiles[t].x + p % 2 : tiles[t].x + 4 * k + p;
          py = quad ? tiles[t].y + p / 2 : tiles[t].y;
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
            if (sat3) a = sat3_acc(j.post.zp_in, ws[l], bias[l], mult[l], shift[l], direction);
            beat.data[p][l] = a;
            q[px*4096+py][l] =
                model_q(j, a, ws[l], bias[l], mult[l], shift[l], rw[64*(px%2)+8*l+:8], l);
          end
        end
        beat_q.push_back(beat);
      end
    end

    // Expected words
    words = 0;
    if (!pooled) begin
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
          end else begin
            $display("TEST FAILED: generator left pooled pixel %0d,%0d unpaired", px, py);
            errors++;
          end
          expect_job[key] = n;
          written.delete(key);
          words++;
        end
      end
    end
    words_per_job[n] = words;
    jobs_made = n + 1;
    written_per_job[n] = 0;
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
      for (int w = 0; w < VPU_WR_PORTS; w++) begin
        if (spw_valid[w] && spw_gnt[w]) begin
          automatic int a = int'(spw_addr[w]);
          words_written++;
          if (!expect_word.exists(a)) begin
            $display("TEST FAILED: write to unexpected word %0d at cycle %0d", a, cycle);
            errors++;
          end else if (written.exists(a)) begin
            $display("TEST FAILED: second write to word %0d at cycle %0d", a, cycle);
            errors++;
          end else begin
            written[a] = 1'b1;
            written_per_job[expect_job[a]]++;
            if (spw_data[w] !== expect_word[a]) begin
              errors++;
              if (errors < 10) begin
                $display("mismatch at word %0d (job %0d): got %h expected %h", a, expect_job[a],
                         spw_data[w], expect_word[a]);
              end
            end
          end
        end
      end
      if (job_done_valid) begin
        if (done_q.size() == 0 || job_done !== done_q[0]) begin
          $display("TEST FAILED: unexpected job done at cycle %0d", cycle);
          errors++;
        end else begin
          void'(done_q.pop_front());
          if (written_per_job[done_idx] != words_per_job[done_idx]) begin
            $display("TEST FAILED: job %0d done after %0d of %0d words", done_idx,
                     written_per_job[done_idx], words_per_job[done_idx]);
            errors++;
          end
        end
        jobs_done++;
        done_idx++;
        if (jobs_done % 10 == 0)
          $display("%0d jobs done, %0d words checked", jobs_done, words_written);
      end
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
        expect_job.delete(stale[i]);
        written.delete(stale[i]);
      end
      beat_q = {};
      wsum_q = {};
      done_q = {};
      done_idx = jobs_made;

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
      make_job(n);
    end
    while (done_q.size() > 0 || beat_q.size() > 0) @(posedge clk);
    repeat (20) @(posedge clk);

    if (!idle) begin
      $display("TEST FAILED: not idle at the end");
      errors++;
    end
    if (written.size() != expect_word.size()) begin
      $display("TEST FAILED: %0d of %0d words written", written.size(), expect_word.size());
      errors++;
    end
    $display("%0d jobs, %0d words checked, %0d errors", jobs_done, words_written, errors);
    $display("beats accepted in %0d of %0d offered cycles", accepted_beats, offered_cycles);
    $display("step-3 clamps: %0d high, %0d low", sat3_high, sat3_low);
    $display("  bytes that differ without the clamp: %0d high, %0d low", sat3_high_seen,
             sat3_low_seen);
    $display("  bytes that differ with an edge off by one: %0d high, %0d low", sat3_high_edge,
             sat3_low_edge);
    if (sat3_pct > 0 && (sat3_high_seen == 0 || sat3_low_seen == 0 ||
                         sat3_high_edge == 0 || sat3_low_edge == 0)) begin
      $display("TEST FAILED: the run did not show the step-3 clamp in both directions");
      errors++;
    end
    if ($test$plusargs("reset_at") && resets_done == 0) begin
      $display("TEST FAILED: the run ended before its reset");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
