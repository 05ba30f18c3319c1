// Input transform

module pnp_itx
  import pnp_pkg::*;
  import pnp_itx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_step_valid,
    input step_t i_step,
    output logic o_step_ready,
    output logic [ITX_PORTS-1:0] o_sp_valid,
    output spad_addr_t [ITX_PORTS-1:0] o_sp_addr,
    input logic [ITX_PORTS-1:0] i_sp_gnt,
    input spad_word_t [ITX_PORTS-1:0] i_sp_rdata,
    input logic [ITX_PORTS-1:0] i_sp_rvalid,
    output logic o_v_valid,
    output step_t o_v_step,
    output vin_t o_v_data,
    output vpair_t o_v_pair,
    output logic o_retire_valid,
    output logic o_retire_task_last,
    input logic i_clear,
    output logic o_idle
);

  logic win_valid;
  step_t win_step;
  window_t window;
  logic fetch_idle;
  logic down_idle;
  logic int_valid;
  step_t int_step;
  vin_t int_data;
  vpair_t int_pair;
  logic fp_valid;
  step_t fp_step;
  vin_t fp_data;
  logic fp_idle;
  logic fp_retire_valid;
  logic fp_retire_task_last;
  logic out_fp_r;
  logic out_fp;

  // Line buffer and scratchpad reads
  pnp_itx_fetch u_fetch (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_step_valid(i_step_valid),
      .i_step(i_step),
      .o_step_ready(o_step_ready),
      .o_sp_valid(o_sp_valid),
      .o_sp_addr(o_sp_addr),
      .i_sp_gnt(i_sp_gnt),
      .i_sp_rdata(i_sp_rdata),
      .i_sp_rvalid(i_sp_rvalid),
      .i_down_idle(down_idle),
      .o_win_valid(win_valid),
      .o_win_step(win_step),
      .o_window(window),
      .i_clear(i_clear),
      .o_idle(fetch_idle)
  );

  // INT8 pixel select and transform
  pnp_itx_window u_window (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(win_valid & ~win_step.fp16),
      .i_step(win_step),
      .i_window(window[0]),
      .i_clear(i_clear),
      .o_v_valid(int_valid),
      .o_v_step(int_step),
      .o_v_data(int_data),
      .o_v_pair(int_pair)
  );

  // FP16 transform
  pnp_itx_fp u_fp (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(win_valid & win_step.fp16),
      .i_step(win_step),
      .i_window(window),
      .i_clear(i_clear),
      .o_v_valid(fp_valid),
      .o_v_step(fp_step),
      .o_v_data(fp_data),
      .o_retire_valid(fp_retire_valid),
      .o_retire_task_last(fp_retire_task_last),
      .o_idle(fp_idle)
  );

  assign down_idle = ~int_valid & fp_idle;

  // Register the latest format, so that the step lines hold until the next step
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_fp_r <= 1'b0;
    end else if (i_clear) begin
      out_fp_r <= 1'b0;
    end else begin
      out_fp_r <= out_fp;
    end
  end

  assign out_fp = fp_valid | (out_fp_r & ~int_valid);
  assign o_v_valid = int_valid | fp_valid;
  assign o_v_step = out_fp ? fp_step : int_step;
  assign o_v_data = out_fp ? fp_data : int_data;
  assign o_v_pair = out_fp ? '0 : int_pair;

  // Retire steps a cycle early
  assign o_retire_valid = (win_valid & ~win_step.fp16) | fp_retire_valid;
  assign o_retire_task_last = fp_retire_valid ? fp_retire_task_last : win_step.task_last;
  assign o_idle = fetch_idle & ~o_v_valid & fp_idle;

`ifndef SYNTHESIS
  localparam int unsigned IN_FLIGHT_MAX = 16;
  localparam int unsigned ORDER_AW = $clog2(IN_FLIGHT_MAX);

  step_t order_r[IN_FLIGHT_MAX];
  logic [ORDER_AW-1:0] order_wr_r;
  logic [ORDER_AW-1:0] order_rd_r;
  logic [ORDER_AW:0] order_count_r;
  int unsigned fp_gap_r;

  // Record accepted steps
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      order_wr_r <= '0;
      order_rd_r <= '0;
      order_count_r <= '0;
    end else begin
      if (i_step_valid && o_step_ready) begin
        order_r[order_wr_r] <= i_step;
        order_wr_r <= order_wr_r + 1'b1;
      end
      if (o_v_valid) begin
        order_rd_r <= order_rd_r + 1'b1;
      end
      order_count_r <= order_count_r + (ORDER_AW + 1)'(i_step_valid && o_step_ready) -
          (ORDER_AW + 1)'(o_v_valid);
    end
  end

  // Count the FP16 gap
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      fp_gap_r <= FP_STEP_CYCLES;
    end else if (o_v_valid && o_v_step.fp16) begin
      fp_gap_r <= 1;
    end else if (fp_gap_r < FP_STEP_CYCLES) begin
      fp_gap_r <= fp_gap_r + 1;
    end
  end

  // Check the output order
  property p_output_order;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_v_valid |-> order_count_r != '0 && o_v_step == order_r[order_rd_r];
  endproperty
  a_output_order :
  assert property (p_output_order);

  property p_in_flight_bound;
    @(posedge i_clk) disable iff (!i_rst_n) order_count_r <= (ORDER_AW + 1)'(IN_FLIGHT_MAX);
  endproperty
  a_in_flight_bound :
  assert property (p_in_flight_bound);

  // Check FP16 step spacing
  property p_fp16_spacing;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_v_valid && o_v_step.fp16 |-> fp_gap_r >= FP_STEP_CYCLES;
  endproperty
  a_fp16_spacing :
  assert property (p_fp16_spacing);

  // Check one format out
  property p_one_format;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) !(int_valid && fp_valid);
  endproperty
  a_one_format :
  assert property (p_one_format);

  // Check the retire timing
  property p_retire_then_output;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) o_retire_valid |=> o_v_valid;
  endproperty
  a_retire_then_output :
  assert property (p_retire_then_output);

  // Check the pair is zero outside sparse steps
  property p_pair_zero;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_v_valid && !o_v_step.sparse |-> o_v_pair == '0;
  endproperty
  a_pair_zero :
  assert property (p_pair_zero);

  // Check the FP16 latency
  property p_fp16_latency;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    win_valid && win_step.fp16 |-> ##FP_WIN_LAT o_v_valid && o_v_step.fp16;
  endproperty
  a_fp16_latency :
  assert property (p_fp16_latency);
`endif

endmodule
