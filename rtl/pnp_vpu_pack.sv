// Output word packing and 2x2 pooling

module pnp_vpu_pack
  import pnp_pkg::*;
#(
    localparam int unsigned WORDS = 2,
    localparam int unsigned X_W   = 13
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_valid,
    input logic [DRAIN_PX-1:0][LANES-1:0][7:0] i_q,
    input logic [X_W-2:0] i_pair,
    input logic i_row_odd,
    input logic i_quad,
    input logic i_last,
    input logic i_ctx,
    input spad_addr_t i_row_addr,
    input pool_e i_pool,
    input logic [15:0] i_row_pitch,
    input logic [10:0] i_tile_cols,
    input logic i_stride2,
    input logic i_odd,
    input logic i_row_end,
    output logic o_valid,
    output logic [WORDS-1:0] o_word_valid,
    output spad_addr_t [WORDS-1:0] o_addr,
    output spad_word_t [WORDS-1:0] o_data,
    output logic o_last,
    output logic o_ctx
);

  localparam int unsigned TILE_BEATS = 4;

  typedef logic [LANES-1:0][7:0] pixel_t;

  pixel_t [DRAIN_PX-1:0] tile_hold_r[TILE_BEATS];
  pixel_t pair_hold_r;
  pixel_t third_r[3];
  logic [$clog2(TILE_BEATS)-1:0] beat;
  logic pooled;
  logic [X_W-2:0] pool_col;
  logic last_col;
  pixel_t pool_low;
  pixel_t pool_high;
  pixel_t pool_quad;
  logic [WORDS-1:0] word_valid;
  spad_addr_t [WORDS-1:0] addr;
  spad_word_t [WORDS-1:0] data;
  logic valid_r;
  logic [WORDS-1:0] word_valid_r;
  spad_addr_t [WORDS-1:0] addr_r;
  spad_word_t [WORDS-1:0] data_r;
  logic last_r;
  logic ctx_r;

  // Max or rounded average of one 2x2 window, per lane
  function automatic pixel_t pool4(input pixel_t a, input pixel_t b, input pixel_t c,
                                   input pixel_t d, input pool_e kind);
    pixel_t result;
    logic signed [9:0] sum;
    logic signed [7:0] top;
    for (int l = 0; l < LANES; l++) begin
      sum = 10'($signed(a[l])) + 10'($signed(b[l])) + 10'($signed(c[l])) + 10'($signed(d[l])) +
          10'sd2;
      top = $signed(a[l]);
      if ($signed(b[l]) > top) top = $signed(b[l]);
      if ($signed(c[l]) > top) top = $signed(c[l]);
      if ($signed(d[l]) > top) top = $signed(d[l]);
      result[l] = (kind == POOL_AVG) ? 8'(sum >>> 2) : top;
    end
    return result;
  endfunction

  // Pick the window partners
  assign pooled = i_pool != POOL_NONE;
  assign beat = i_pair[2:1];
  assign pool_col = i_pair;
  assign last_col = pool_col == (X_W - 1)'(i_tile_cols - 11'd1);
  assign pool_low = pool4(tile_hold_r[beat][0], tile_hold_r[beat][1], i_q[0], i_q[1], i_pool);
  assign pool_high = pool4(tile_hold_r[beat][2], tile_hold_r[beat][3], i_q[2], i_q[3], i_pool);
  assign pool_quad = pool4(i_q[0], i_q[1], i_q[2], i_q[3], i_pool);

  // Form the words of the beat
  always_comb begin
    word_valid = '0;
    addr[0] = i_row_addr + spad_addr_t'(i_pair);
    addr[1] = i_quad ? addr[0] + i_row_pitch : addr[0] + spad_addr_t'(1);
    data[0] = {i_q[1], i_q[0]};
    data[1] = {i_q[3], i_q[2]};
    if (!pooled) begin
      word_valid = '1;

      // Pair a stride-2 row across its two tiles
      if (i_stride2) begin
        word_valid[1] = i_odd | i_row_end;
        if (i_odd) begin
          data[0] = {i_q[0], third_r[2]};
          data[1] = {i_q[2], i_q[1]};
        end
      end
    end else if (!i_quad) begin
      addr[0] = i_row_addr + spad_addr_t'(i_pair[X_W-2:1]);
      data[0] = {pool_high, pool_low};
      word_valid[0] = i_row_odd;
    end else begin
      addr[0] = i_row_addr + spad_addr_t'(i_pair[X_W-2:1]);
      data[0] = pool_col[0] ? {pool_quad, pair_hold_r} : {pixel_t'(0), pool_quad};
      word_valid[0] = pool_col[0] | last_col;
    end
  end

  // Keep the upper tile of a direct pair and the even pixel of a Winograd pair
  always_ff @(posedge i_clk) begin
    if (i_valid && pooled && !i_quad && !i_row_odd) begin
      tile_hold_r[beat] <= i_q;
    end
    if (i_valid && pooled && i_quad && !pool_col[0]) begin
      pair_hold_r <= pool_quad;
    end
  end

  // Delay third pixels by one tile, the three row beats that the partner
  // pixel comes after. The partner tile always follows in the same batch.
  always_ff @(posedge i_clk) begin
    if (i_valid && i_stride2) begin
      third_r[0] <= i_q[2];
      third_r[1] <= third_r[0];
      third_r[2] <= third_r[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else if (i_clear) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      word_valid_r <= word_valid;
      addr_r <= addr;
      data_r <= data;
      last_r <= i_last;
      ctx_r <= i_ctx;
    end
  end

  assign o_valid = valid_r;
  assign o_word_valid = word_valid_r;
  assign o_addr = addr_r;
  assign o_data = data_r;
  assign o_last = last_r;
  assign o_ctx = ctx_r;

`ifndef SYNTHESIS
  // Third pixels waiting for their partner, and the word each waits for
  logic [1:0] held_r;
  spad_addr_t third_addr_r[3];
  logic [2:0] held_next;

  assign held_next = 3'(held_r) + 3'(i_valid && i_stride2 && !i_odd && !i_row_end)
      - 3'(i_valid && i_stride2 && i_odd);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else if (i_clear) begin
      held_r <= '0;
    end else begin
      held_r <= held_next[1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && i_stride2) begin
      third_addr_r[0] <= addr[1];
      third_addr_r[1] <= third_addr_r[0];
      third_addr_r[2] <= third_addr_r[1];
    end
  end

  // At most one tile of third pixels waits, and an odd beat always finds one
  property p_third_has_partner;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) i_valid && i_stride2 |-> held_next <= 3'd3;
  endproperty
  a_third_has_partner :
  assert property (p_third_has_partner);

  property p_third_word;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_valid && i_stride2 && i_odd |-> third_addr_r[2] == addr[0];
  endproperty
  a_third_word :
  assert property (p_third_word);

  // A job leaves no third pixel behind
  property p_third_none_at_end;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) i_valid && i_last |-> held_next == '0;
  endproperty
  a_third_none_at_end :
  assert property (p_third_none_at_end);

  property p_stride2_rows;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) i_valid && i_stride2 |-> !pooled && !i_quad;
  endproperty
  a_stride2_rows :
  assert property (p_stride2_rows);
`endif

endmodule
