// MAC array

module pnp_mac
  import pnp_pkg::*;
#(
    // Fewer groups serve only a reduced layout
    parameter int unsigned POSITION_GROUPS = GROUPS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_v_valid,
    input step_t i_v_step,
    input opnd_t [POSITION_GROUPS-1:0][LANES-1:0] i_v_data,
    input elem_t [POSITION_GROUPS-1:0][LANES-1:0] i_v_pair,
    input logic i_wset_valid,
    input logic [3:0] i_wset_group,
    input logic i_wset_all,
    input wset_t i_wset_data,
    input wsel_t i_wset_sel,
    output logic o_swapped,
    output logic o_p_valid,
    output step_t o_p_step,
    output psum_t [POSITION_GROUPS-1:0][LANES-1:0] o_p_data,
    output logic o_busy,
    input logic i_clear,
    output logic o_idle
);

  // FP16 pipeline stages
  localparam int unsigned FP_STAGES = 4;
  localparam logic [1:0] LAST_PHASE = 2'(FP_STEP_CYCLES - 1);

  logic enter_work;
  logic enter_swap;
  logic enter_fp;
  logic [POSITION_GROUPS-1:0] wset_write;
  logic mul_valid_r;
  step_t mul_step_r;
  logic tree_valid_r;
  step_t tree_step_r;
  logic out_valid_r;
  step_t out_step_r;
  logic swapped_r;
  logic mul_work;
  logic tree_work;
  logic [FP_STAGES-1:0] fp_valid_r;
  logic [FP_STAGES-1:0] fp_work_r;
  logic [FP_STAGES-1:0][1:0] fp_phase_r;
  logic [FP_STAGES-1:0] fp_last;

  // Decode the entering step
  assign enter_work = i_v_valid & ~i_v_step.idle;
  assign enter_swap = enter_work & i_v_step.swap;
  assign enter_fp   = i_v_valid & i_v_step.fp16;
  assign mul_work   = mul_valid_r & ~mul_step_r.idle;
  assign tree_work  = tree_valid_r & ~tree_step_r.idle;

  always_comb begin
    for (int s = 0; s < FP_STAGES; s++) begin
      fp_last[s] = fp_valid_r[s] && fp_phase_r[s] == LAST_PHASE;
    end
  end

  // Select shadow sets to fill
  always_comb begin
    for (int g = 0; g < POSITION_GROUPS; g++) begin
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
      mul_valid_r <= i_v_valid & ~i_v_step.fp16;
      tree_valid_r <= mul_valid_r;
      out_valid_r <= tree_valid_r | fp_last[FP_STAGES-1];
      swapped_r <= enter_swap;
    end
  end

  // Sequence FP16 step cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      fp_valid_r <= '0;
      fp_work_r  <= '0;
      fp_phase_r <= '0;
    end else begin
      if (enter_fp) begin
        fp_valid_r[0] <= 1'b1;
        fp_work_r[0]  <= ~i_v_step.idle;
        fp_phase_r[0] <= 2'd0;
      end else if (fp_valid_r[0] && !fp_last[0]) begin
        fp_phase_r[0] <= fp_phase_r[0] + 2'd1;
      end else begin
        fp_valid_r[0] <= 1'b0;
        fp_work_r[0]  <= 1'b0;
      end
      for (int s = 1; s < FP_STAGES; s++) begin
        fp_valid_r[s] <= fp_valid_r[s-1];
        fp_work_r[s]  <= fp_work_r[s-1];
        fp_phase_r[s] <= fp_phase_r[s-1];
      end
    end
  end

  // Carry steps beside sums
  always_ff @(posedge i_clk) begin
    if (i_v_valid) begin
      mul_step_r <= i_v_step;
    end
    if (mul_valid_r || fp_last[0]) begin
      tree_step_r <= mul_step_r;
    end
    if (tree_valid_r || fp_last[FP_STAGES-1]) begin
      out_step_r <= tree_step_r;
    end
  end

  // Position groups
  for (genvar g = 0; g < POSITION_GROUPS; g++) begin : g_group
    pnp_mac_group u_group (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_load(enter_work),
        .i_swap(enter_swap),
        .i_data(i_v_data[g]),
        .i_pair(i_v_pair[g]),
        .i_wset_write(wset_write[g]),
        .i_wset_data(i_wset_data),
        .i_wset_select(i_wset_sel),
        .i_mul_en(mul_work),
        .i_sum_en(tree_work),
        .i_fp16(i_v_step.fp16),
        .i_diagonal(i_v_step.mode == MODE_DW),
        .i_fp_mul_en(fp_work_r[0]),
        .i_fp_align_en(fp_work_r[1]),
        .i_fp_sum_en(fp_work_r[2]),
        .i_fp_round_en(fp_work_r[3]),
        .i_fp_round_phase(fp_phase_r[3]),
        .o_psum(o_p_data[g])
    );
  end

  assign o_swapped = swapped_r;
  assign o_p_valid = out_valid_r;
  assign o_p_step = out_step_r;
  assign o_busy = mul_work | fp_work_r[0];
  assign o_idle = ~mul_valid_r & ~tree_valid_r & ~out_valid_r & ~|fp_valid_r;

`ifndef SYNTHESIS
  // Check the group count
  if (POSITION_GROUPS < 1 || POSITION_GROUPS > GROUPS) begin : g_groups_check
    $error("POSITION_GROUPS must be 1 to %0d", GROUPS);
  end

  // Check the fixed latency
  property p_fixed_latency;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_v_valid && !i_v_step.fp16 |-> ##MAC_LAT o_p_valid && o_p_step == $past(
        i_v_step, MAC_LAT
    );
  endproperty
  a_fixed_latency :
  assert property (p_fixed_latency);

  property p_fixed_latency_fp;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_v_valid && i_v_step.fp16 |-> ##MAC_LAT_FP o_p_valid && o_p_step == $past(
        i_v_step, MAC_LAT_FP
    );
  endproperty
  a_fixed_latency_fp :
  assert property (p_fixed_latency_fp);

  property p_no_stray_sums;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) o_p_valid |-> $past(
        i_v_valid && !i_v_step.fp16, MAC_LAT
    ) || $past(
        i_v_valid && i_v_step.fp16, MAC_LAT_FP
    );
  endproperty
  a_no_stray_sums :
  assert property (p_no_stray_sums);

  // Check FP16 step spacing
  property p_fp_step_spacing;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) i_v_valid |-> !fp_valid_r[0] || fp_last[0];
  endproperty
  a_fp_step_spacing :
  assert property (p_fp_step_spacing);

  // Check formats never mix
  property p_one_format;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_v_valid |-> (i_v_step.fp16 ? !mul_valid_r && !tree_valid_r : fp_valid_r == '0);
  endproperty
  a_one_format :
  assert property (p_one_format);

  // Check no fill at swap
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

  property p_clear_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_clear |-> o_idle && !i_v_valid;
  endproperty
  a_clear_when_idle :
  assert property (p_clear_when_idle);
`endif

endmodule
