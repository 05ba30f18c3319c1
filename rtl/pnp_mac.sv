// MAC array

module pnp_mac
  import pnp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_v_valid,
    input step_t i_v_step,
    input vin_t i_v_data,
    input logic i_wset_valid,
    input logic [3:0] i_wset_group,
    input logic i_wset_all,
    input wset_t i_wset_data,
    output logic o_swapped,
    output logic o_p_valid,
    output step_t o_p_step,
    output psums_t o_p_data,
    output logic o_busy,
    input logic i_clear,
    output logic o_idle
);

  logic enter_work;
  logic enter_swap;
  logic [GROUPS-1:0] wset_write;
  logic mul_valid_r;
  step_t mul_step_r;
  logic tree_valid_r;
  step_t tree_step_r;
  logic out_valid_r;
  step_t out_step_r;
  logic swapped_r;
  logic mul_work;
  logic tree_work;

  // Decode the entering step
  assign enter_work = i_v_valid & ~i_v_step.idle;
  assign enter_swap = enter_work & i_v_step.swap;
  assign mul_work   = mul_valid_r & ~mul_step_r.idle;
  assign tree_work  = tree_valid_r & ~tree_step_r.idle;

  // Select the shadow sets to fill
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      wset_write[g] = i_wset_valid & (i_wset_all | (i_wset_group == 4'(g)));
    end
  end

  // Advance the stage flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_valid_r <= 1'b0;
      tree_valid_r <= 1'b0;
      out_valid_r <= 1'b0;
      swapped_r <= 1'b0;
    end else if (i_clear) begin
      mul_valid_r <= 1'b0;
      tree_valid_r <= 1'b0;
      out_valid_r <= 1'b0;
      swapped_r <= 1'b0;
    end else begin
      mul_valid_r <= i_v_valid;
      tree_valid_r <= mul_valid_r;
      out_valid_r <= tree_valid_r;
      swapped_r <= enter_swap;
    end
  end

  // Carry each step beside its sums
  always_ff @(posedge i_clk) begin
    if (i_v_valid) begin
      mul_step_r <= i_v_step;
    end
    if (mul_valid_r) begin
      tree_step_r <= mul_step_r;
    end
    if (tree_valid_r) begin
      out_step_r <= tree_step_r;
    end
  end

  // Position groups
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    pnp_mac_group u_group (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_load(enter_work),
        .i_swap(enter_swap),
        .i_data(i_v_data[g]),
        .i_wset_write(wset_write[g]),
        .i_wset_data(i_wset_data),
        .i_mul_en(mul_work),
        .i_sum_en(tree_work),
        .o_psum(o_p_data[g])
    );
  end

  assign o_swapped = swapped_r;
  assign o_p_valid = out_valid_r;
  assign o_p_step = out_step_r;
  assign o_busy = mul_work;
  assign o_idle = ~mul_valid_r & ~tree_valid_r & ~out_valid_r;

`ifndef SYNTHESIS
  // Check the fixed latency and the unchanged step
  property p_fixed_latency;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_v_valid |-> ##MAC_LAT o_p_valid && o_p_step == $past(
        i_v_step, MAC_LAT
    );
  endproperty
  a_fixed_latency :
  assert property (p_fixed_latency);

  property p_no_stray_sums;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) o_p_valid |-> $past(
        i_v_valid, MAC_LAT
    );
  endproperty
  a_no_stray_sums :
  assert property (p_no_stray_sums);

  // Forbid a shadow write in the cycle of a swap
  property p_no_fill_at_swap;
    @(posedge i_clk) disable iff (!i_rst_n) enter_swap |-> !i_wset_valid;
  endproperty
  a_no_fill_at_swap :
  assert property (p_no_fill_at_swap);

  property p_idle_without_swap;
    @(posedge i_clk) disable iff (!i_rst_n) i_v_valid && i_v_step.idle |-> !i_v_step.swap;
  endproperty
  a_idle_without_swap :
  assert property (p_idle_without_swap);

  // Reject FP16 steps until the FP16 lanes are built
  property p_int8_only;
    @(posedge i_clk) disable iff (!i_rst_n) enter_work |-> !i_v_step.fp16;
  endproperty
  a_int8_only :
  assert property (p_int8_only);

  property p_clear_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_clear |-> o_idle && !i_v_valid;
  endproperty
  a_clear_when_idle :
  assert property (p_clear_when_idle);
`endif

endmodule
