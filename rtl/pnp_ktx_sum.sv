// Kernel transform weight sums

module pnp_ktx_sum
  import pnp_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input  logic   i_clk,
    input  logic   i_rst_n,
    input  logic   i_valid,
    input  wset_t  i_set,
    input  logic   i_zero,
    input  logic   i_sum_clear,
    input  logic   i_sum_last,
    input  logic   i_buffer,
    output logic   o_wsum_valid,
    output logic   o_wsum_buf,
    output wsums_t o_wsum,
    input  logic   i_wsum_ready,
    input  logic   i_clear,
    output logic   o_busy
);

  localparam int unsigned PART_W = WREG_W + 2;
  localparam int unsigned PASS_W = WREG_W + 3;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [PASS_W-1:0] pass_sum_t;
  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;

  part_t [LANES-1:0][1:0] part;
  logic a_valid_r;
  logic a_sum_clear_r;
  logic a_sum_last_r;
  logic a_buffer_r;
  part_t [LANES-1:0][1:0] a_part_r;

  wsums_t total;
  wsums_t acc_r;

  wsums_t fifo_sums_r[DEPTH];
  logic [DEPTH-1:0] fifo_buf_r;
  ptr_t fifo_wr_r;
  ptr_t fifo_rd_r;
  count_t fifo_count_r;
  logic push;
  logic pop;

  // Stage A: fold the eight input lanes to two partial sums; FP16 sets add zero
  always_comb begin
    for (int o = 0; o < LANES; o++) begin
      for (int half = 0; half < 2; half++) begin
        part[o][half] = '0;
        for (int i = 0; i < LANES / 2; i++) begin
          part[o][half] = part[o][half] + part_t'(i_set[o][half*LANES/2+i]);
        end
        if (i_zero) begin
          part[o][half] = '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      a_valid_r <= 1'b0;
    end else begin
      a_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      a_part_r <= part;
      a_sum_clear_r <= i_sum_clear;
      a_sum_last_r <= i_sum_last;
      a_buffer_r <= i_buffer;
    end
  end

  // Stage B: add the pass to the running sums
  always_comb begin
    for (int o = 0; o < LANES; o++) begin
      pass_sum_t pass_sum;
      pass_sum = pass_sum_t'(a_part_r[o][0]) + pass_sum_t'(a_part_r[o][1]);
      total[o] = (a_sum_clear_r ? wsum_t'(0) : acc_r[o]) + wsum_t'(pass_sum);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      acc_r <= '0;
    end else if (a_valid_r && !a_sum_last_r) begin
      acc_r <= total;
    end
  end

  // Queue finished sums until post-processing takes them
  assign push = a_valid_r && a_sum_last_r;
  assign pop  = o_wsum_valid && i_wsum_ready;

  always_ff @(posedge i_clk) begin
    if (push) begin
      fifo_sums_r[fifo_wr_r] <= total;
      fifo_buf_r[fifo_wr_r]  <= a_buffer_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      fifo_wr_r <= '0;
      fifo_rd_r <= '0;
      fifo_count_r <= '0;
    end else begin
      if (push) begin
        fifo_wr_r <= (fifo_wr_r == ptr_t'(DEPTH - 1)) ? '0 : fifo_wr_r + ptr_t'(1);
      end
      if (pop) begin
        fifo_rd_r <= (fifo_rd_r == ptr_t'(DEPTH - 1)) ? '0 : fifo_rd_r + ptr_t'(1);
      end
      fifo_count_r <= fifo_count_r + count_t'(push) - count_t'(pop);
    end
  end

  assign o_wsum_valid = (fifo_count_r != '0);
  assign o_wsum = fifo_sums_r[fifo_rd_r];
  assign o_wsum_buf = fifo_buf_r[fifo_rd_r];
  assign o_busy = a_valid_r;

  // Assertions
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> (fifo_count_r < count_t'(DEPTH))
      || pop);

  a_wsum_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      o_wsum_valid && !i_wsum_ready |=> o_wsum_valid && $stable(
      o_wsum
  ) && $stable(
      o_wsum_buf
  ));

endmodule
