// Input transform

module pnp_itx
  import pnp_pkg::*;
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
    output logic o_retire_valid,
    output logic o_retire_task_last,
    input logic i_clear,
    output logic o_idle
);

  logic win_valid;
  step_t win_step;
  spad_word_t [ITX_PORTS-1:0] window;
  logic fetch_idle;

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
      .o_win_valid(win_valid),
      .o_win_step(win_step),
      .o_window(window),
      .i_clear(i_clear),
      .o_idle(fetch_idle)
  );

  // Pixel select and transform
  pnp_itx_window u_window (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(win_valid),
      .i_step(win_step),
      .i_window(window),
      .i_clear(i_clear),
      .o_v_valid(o_v_valid),
      .o_v_step(o_v_step),
      .o_v_data(o_v_data)
  );

  // Retire a step once its words are in the window register
  assign o_retire_valid = win_valid;
  assign o_retire_task_last = win_step.task_last;
  assign o_idle = fetch_idle & ~o_v_valid;

`ifndef SYNTHESIS
  localparam int unsigned IN_FLIGHT_MAX = 8;
  localparam int unsigned ORDER_AW = $clog2(IN_FLIGHT_MAX);

  step_t order_r[IN_FLIGHT_MAX];
  logic [ORDER_AW-1:0] order_wr_r;
  logic [ORDER_AW-1:0] order_rd_r;
  logic [ORDER_AW:0] order_count_r;

  // Record accepted steps to check the output order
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

  // Check that steps leave in order and unchanged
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

  // Retire each step one cycle before it reaches the array
  property p_retire_then_output;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) o_retire_valid |=> o_v_valid;
  endproperty
  a_retire_then_output :
  assert property (p_retire_then_output);
`endif

endmodule
