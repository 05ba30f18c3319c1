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

  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [PASS_W-1:0] pass_sum_t;

  typedef struct packed {
    logic   buffer;
    wsums_t sums;
  } done_t;

  part_t [LANES-1:0][1:0] part;
  logic a_valid_r;
  logic a_sum_last_r;
  logic a_buffer_r;
  part_t [LANES-1:0][1:0] a_part_r;

  wsums_t total;
  wsums_t acc_r;

  done_t done_in;
  done_t done_head;
  logic done_empty;
  logic done_full;
  logic push;
  logic pop;

  // Stage A, fold the lanes
  // FP16 sets add zero.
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
      a_sum_last_r <= i_sum_last;
      a_buffer_r <= i_buffer;
    end
  end

  // Stage B, running sums
  always_comb begin
    for (int o = 0; o < LANES; o++) begin
      pass_sum_t pass_sum;
      pass_sum = pass_sum_t'(a_part_r[o][0]) + pass_sum_t'(a_part_r[o][1]);
      total[o] = acc_r[o] + wsum_t'(pass_sum);
    end
  end

  // Clear the running sums as a sum's first pass enters stage A, to keep the clear's wide
  // fan-out off the adders. A sum cut short by a clear is dropped.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      acc_r <= '0;
    end else if (i_valid && i_sum_clear) begin
      acc_r <= '0;
    end else if (a_valid_r && !a_sum_last_r) begin
      acc_r <= total;
    end
  end

  // Queue finished sums
  assign push = a_valid_r && a_sum_last_r;
  assign pop = o_wsum_valid && i_wsum_ready;

  assign done_in.buffer = a_buffer_r;
  assign done_in.sums = total;

  pnp_fifo #(
      .WIDTH($bits(done_t)),
      .DEPTH(DEPTH)
  ) u_done (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_push (push),
      .i_data (done_in),
      .i_pop  (pop),
      .o_data (done_head),
      .o_empty(done_empty),
      .o_full (done_full),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_wsum_valid = !done_empty;
  assign o_wsum = done_head.sums;
  assign o_wsum_buf = done_head.buffer;
  assign o_busy = a_valid_r;

  // Assertions
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !done_full || pop);

  a_wsum_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      o_wsum_valid && !i_wsum_ready |=> o_wsum_valid && $stable(
      o_wsum
  ) && $stable(
      o_wsum_buf
  ));

endmodule
