// FP16 output words and 2x2 pooling

module pnp_vpu_pool
  import pnp_pkg::*;
  import pnp_fp_pkg::*;
#(
    localparam int unsigned X_W = 13,
    localparam int unsigned LAT = 2 + 2 * FP_ADD_SPLIT_LAT
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_valid,
    input logic [LANES-1:0][15:0] i_q,
    input logic [X_W-1:0] i_x,
    input logic i_row_odd,
    input logic i_last,
    input logic i_ctx,
    input spad_addr_t i_row_addr,
    input pool_e i_pool,
    output logic o_valid,
    output logic o_word_valid,
    output spad_addr_t o_addr,
    output spad_word_t o_data,
    output logic o_last,
    output logic o_ctx,
    output logic o_busy
);

  typedef logic [LANES-1:0][15:0] pixel_t;
  typedef logic [LANES-1:0][31:0] wide_t;

  // Window pixels a, b, c, d are (x, y), (x+1, y), (x, y+1), (x+1, y+1)
  pixel_t row_hold_r[16];
  pixel_t c_hold_r;
  pixel_t a_pixel;
  pixel_t b_pixel;
  pixel_t window_max;
  logic pooled;
  logic take_c;
  logic take_d;

  wide_t left;
  wide_t right;
  wide_t left_r;
  wide_t right_r;
  wide_t pair_sum;
  wide_t top_sum_r;
  wide_t total;
  pixel_t average;

  logic [LAT:1] valid_r;
  logic [LAT:1] take_c_r;
  logic [LAT:1] word_valid_r;
  logic [LAT:1] last_r;
  logic [LAT:1] ctx_r;
  spad_addr_t addr_r[LAT+1];
  pool_e pool_r[LAT+1];
  pixel_t plain_r[LAT+1];
  pixel_t max_r[LAT+1];
  spad_word_t data_r;

  // Order FP16 values with -0 below +0. NaN is handled apart.
  function automatic logic [15:0] order_key(input logic [15:0] value);
    return value[15] ? ~value : {1'b1, value[14:0]};
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic fp16_is_nan(input logic [15:0] value);
    return value[14:10] == 5'h1F && value[9:0] != '0;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [15:0] max4(input logic [15:0] a, input logic [15:0] b,
                                       input logic [15:0] c, input logic [15:0] d);
    logic [15:0] top_ab;
    logic [15:0] top_cd;
    if (fp16_is_nan(a) || fp16_is_nan(b) || fp16_is_nan(c) || fp16_is_nan(d)) begin
      return FP16_QNAN;
    end
    top_ab = (order_key(b) > order_key(a)) ? b : a;
    top_cd = (order_key(d) > order_key(c)) ? d : c;
    return (order_key(top_cd) > order_key(top_ab)) ? top_cd : top_ab;
  endfunction

  // Quarter of an FP32 sum of FP16 values: such a sum is zero, infinite, NaN or
  // at least 2^-24 in magnitude, so lowering the exponent by two is exact
  function automatic logic [31:0] quarter(input logic [31:0] value);
    if (value[30:23] == 8'hFF || value[30:23] == '0) return value;
    return {value[31], value[30:23] - 8'd2, value[22:0]};
  endfunction

  // Classify the beat within its window
  assign pooled  = i_pool != POOL_NONE;
  assign take_c  = pooled && i_row_odd && !i_x[0];
  assign take_d  = pooled && i_row_odd && i_x[0];
  assign a_pixel = row_hold_r[{i_x[3:1], 1'b0}];
  assign b_pixel = row_hold_r[{i_x[3:1], 1'b1}];

  always_ff @(posedge i_clk) begin
    if (i_valid && pooled && !i_row_odd) begin
      row_hold_r[i_x[3:0]] <= i_q;
    end
    if (i_valid && take_c) begin
      c_hold_r <= i_q;
    end
  end

  // Add a + b at the beat of c, and c + d at the beat of d
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      left[l] = fp16_to_fp32(take_c ? a_pixel[l] : c_hold_r[l]);
      right[l] = fp16_to_fp32(take_c ? b_pixel[l] : i_q[l]);
      window_max[l] = max4(a_pixel[l], b_pixel[l], c_hold_r[l], i_q[l]);
    end
  end

  // Stage 1: operands and beat fields
  always_ff @(posedge i_clk) begin
    left_r <= left;
    right_r <= right;
    take_c_r[1] <= take_c;
    word_valid_r[1] <= !pooled || take_d;
    last_r[1] <= i_last;
    ctx_r[1] <= i_ctx;
    addr_r[1] <= i_row_addr + (pooled ? spad_addr_t'(i_x[X_W-1:1]) : spad_addr_t'(i_x));
    pool_r[1] <= i_pool;
    plain_r[1] <= i_q;
    max_r[1] <= window_max;
    for (int k = 2; k <= LAT; k++) begin
      take_c_r[k] <= take_c_r[k-1];
      word_valid_r[k] <= word_valid_r[k-1];
      last_r[k] <= last_r[k-1];
      ctx_r[k] <= ctx_r[k-1];
      addr_r[k] <= addr_r[k-1];
      pool_r[k] <= pool_r[k-1];
      plain_r[k] <= plain_r[k-1];
      max_r[k] <= max_r[k-1];
    end
  end

  // Pair sums, then the sum of both rows, each rounded to FP32
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    pnp_fp_add #(
        .SPLIT_ROUND(1'b1)
    ) u_pair (
        .i_clk(i_clk),
        .i_en (1'b1),
        .i_a  (left_r[l]),
        .i_b  (right_r[l]),
        .o_sum(pair_sum[l])
    );

    pnp_fp_add #(
        .SPLIT_ROUND(1'b1)
    ) u_total (
        .i_clk(i_clk),
        .i_en (1'b1),
        .i_a  (top_sum_r[l]),
        .i_b  (pair_sum[l]),
        .o_sum(total[l])
    );

    assign average[l] = fp32_to_fp16(quarter(total[l]));
  end

  // The top pair's sum waits for the bottom pair's
  always_ff @(posedge i_clk) begin
    if (take_c_r[1+FP_ADD_SPLIT_LAT]) begin
      top_sum_r <= pair_sum;
    end
  end

  // Last stage: pick the word
  always_ff @(posedge i_clk) begin
    case (pool_r[LAT-1])
      POOL_AVG: data_r <= average;
      POOL_MAX: data_r <= max_r[LAT-1];
      default:  data_r <= plain_r[LAT-1];
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (i_clear) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LAT-1:1], i_valid};
    end
  end

  assign o_valid = valid_r[LAT];
  assign o_word_valid = word_valid_r[LAT];
  assign o_addr = addr_r[LAT];
  assign o_data = data_r;
  assign o_last = last_r[LAT];
  assign o_ctx = ctx_r[LAT];
  assign o_busy = valid_r != '0;

`ifndef SYNTHESIS
  // An average's sum is never a nonzero value below 2^-24
  for (genvar l = 0; l < LANES; l++) begin : g_checks
    property p_sum_range;
      @(posedge i_clk) disable iff (!i_rst_n || i_clear)
      valid_r[LAT-1] && word_valid_r[LAT-1] && pool_r[LAT-1] == POOL_AVG |->
        total[l][30:0] == '0 || total[l][30:23] >= 8'd3;
    endproperty
    a_sum_range :
    assert property (p_sum_range);
  end
`endif

endmodule
