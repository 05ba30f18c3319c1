// Input transform FP16 datapath

module pnp_itx_fp
  import pnp_pkg::*;
  import pnp_itx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input step_t i_step,
    input window_t i_window,
    input logic i_clear,
    output logic o_v_valid,
    output step_t o_v_step,
    output vin_t o_v_data,
    output logic o_retire_valid,
    output logic o_retire_task_last,
    output logic o_idle
);

  localparam int unsigned HALF_W = 16;
  localparam int unsigned PAIR_W = $clog2(FP_PAIRS);

  typedef logic [WIN_BEATS-1:0][ITX_PORTS-1:0][HALF_W-1:0] lane_pixels_t;
  typedef logic [GROUPS-1:0][31:0] lane_values_t;

  // Lane serializer
  logic [ITX_PORTS-1:0] forced;
  logic ser_busy_r;
  logic [PAIR_W-1:0] ser_pair_r;
  step_t ser_step_r;
  logic [LANES-1:0][WIN_BEATS-1:0][ITX_PORTS-1:0][HALF_W-1:0] ser_r;

  // Pair entering the lanes
  logic enter_valid;
  logic [PAIR_W-1:0] enter_pair;
  step_t enter_step;
  lane_pixels_t [FP_PAIR_LANES-1:0] enter_pixels;

  // Pairs in the lane pipelines
  logic [FP_LANE_LAT-1:0] pipe_valid_r;
  logic [PAIR_W-1:0] pipe_pair_r[FP_LANE_LAT];
  step_t pipe_step_r[FP_LANE_LAT];
  lane_values_t [FP_PAIR_LANES-1:0] lane_value;
  logic done_valid;
  logic [PAIR_W-1:0] done_pair;
  step_t done_step;

  // Results
  logic [GROUPS-1:0][FP_PAIR_LANES-1:0][31:0] done_values;
  logic v_valid_r;
  step_t v_step_r;
  vin_t v_data_r;

  // Serialize the window by pairs
  assign enter_valid = ser_busy_r;
  assign enter_pair  = ser_pair_r;
  assign enter_step  = ser_step_r;

  always_comb begin
    for (int n = 0; n < FP_PAIR_LANES; n++) begin
      enter_pixels[n] = ser_r[n];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ser_busy_r <= 1'b0;
      ser_pair_r <= '0;
    end else if (i_clear) begin
      ser_busy_r <= 1'b0;
      ser_pair_r <= '0;
    end else if (i_valid) begin
      ser_busy_r <= 1'b1;
      ser_pair_r <= '0;
    end else if (ser_busy_r) begin
      ser_pair_r <= ser_pair_r + PAIR_W'(1);
      if (ser_pair_r == PAIR_W'(FP_PAIRS - 1)) begin
        ser_busy_r <= 1'b0;
      end
    end
  end

  // Load +0 into forced zeros
  // The line buffer leaves them unread.
  always_comb begin
    for (int j = 0; j < ITX_PORTS; j++) begin
      forced[j] = (i_step.mode == MODE_WINO2) & i_step.stride2 &
          ((i_step.round[1] & (j / 4 == 3)) | (i_step.round[0] & (j % 4 == 3)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      ser_step_r <= i_step;
      for (int n = 0; n < LANES; n++) begin
        for (int b = 0; b < WIN_BEATS; b++) begin
          for (int j = 0; j < ITX_PORTS; j++) begin
            ser_r[n][b][j] <= (b == 0 && forced[j]) ? '0 : i_window[b][j][n*HALF_W+:HALF_W];
          end
        end
      end
    end else if (ser_busy_r) begin
      for (int n = 0; n < LANES - FP_PAIR_LANES; n++) begin
        ser_r[n] <= ser_r[n+FP_PAIR_LANES];
      end
    end
  end

  // Transform two lanes a cycle
  for (genvar n = 0; n < FP_PAIR_LANES; n++) begin : g_lane
    pnp_itx_lane u_lane (
        .i_clk(i_clk),
        .i_pixels(enter_pixels[n]),
        .i_wino2(enter_step.mode == MODE_WINO2),
        .i_wino4(enter_step.mode == MODE_WINO4),
        .i_stride2(enter_step.stride2),
        .i_round(enter_step.round),
        .o_value(lane_value[n])
    );
  end

  // Carry pairs beside the lanes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_valid_r <= '0;
    end else if (i_clear) begin
      pipe_valid_r <= '0;
    end else begin
      pipe_valid_r <= {pipe_valid_r[FP_LANE_LAT-2:0], enter_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (enter_valid) begin
      pipe_pair_r[0] <= enter_pair;
      pipe_step_r[0] <= enter_step;
    end
    for (int s = 1; s < FP_LANE_LAT; s++) begin
      if (pipe_valid_r[s-1]) begin
        pipe_pair_r[s] <= pipe_pair_r[s-1];
        pipe_step_r[s] <= pipe_step_r[s-1];
      end
    end
  end

  assign done_valid = pipe_valid_r[FP_LANE_LAT-1];
  assign done_pair  = pipe_pair_r[FP_LANE_LAT-1];
  assign done_step  = pipe_step_r[FP_LANE_LAT-1];

  // Clear unused channel lanes
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int n = 0; n < FP_PAIR_LANES; n++) begin
        done_values[g][n] = done_step.lane_mask[done_pair*FP_PAIR_LANES+n] ? lane_value[n][g] :
            32'd0;
      end
    end
  end

  // Write each pair's lanes as it leaves. The next step's first pair arrives only after
  // the array has taken this V.
  always_ff @(posedge i_clk) begin
    if (done_valid && !done_step.idle) begin
      for (int g = 0; g < GROUPS; g++) begin
        for (int n = 0; n < FP_PAIR_LANES; n++) begin
          v_data_r[g][done_pair*FP_PAIR_LANES+n] <= done_values[g][n];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v_valid_r <= 1'b0;
    end else if (i_clear) begin
      v_valid_r <= 1'b0;
    end else begin
      v_valid_r <= done_valid & (done_pair == PAIR_W'(FP_PAIRS - 1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (done_valid && done_pair == PAIR_W'(FP_PAIRS - 1)) begin
      v_step_r <= done_step;
    end
  end

  // Retire steps a cycle early
  assign o_retire_valid = done_valid & (done_pair == PAIR_W'(FP_PAIRS - 1));
  assign o_retire_task_last = done_step.task_last;

  assign o_v_valid = v_valid_r;
  assign o_v_step = v_step_r;
  assign o_v_data = v_data_r;
  assign o_idle = ~ser_busy_r & (pipe_valid_r == '0) & ~v_valid_r;

`ifndef SYNTHESIS
  // Check window spacing
  property p_window_spacing;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_valid |-> !ser_busy_r || ser_pair_r == PAIR_W'(FP_PAIRS - 1);
  endproperty
  a_window_spacing :
  assert property (p_window_spacing);

  property p_fp16_only;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_step.fp16;
  endproperty
  a_fp16_only :
  assert property (p_fp16_only);

  // Check forced zeros feed +0
  for (genvar j = 0; j < ITX_PORTS; j++) begin : g_forced_checks
    property p_forced_zero;
      @(posedge i_clk) disable iff (!i_rst_n)
      enter_valid && enter_step.mode == MODE_WINO2 && enter_step.stride2 &&
          ((enter_step.round[1] && j / 4 == 3) || (enter_step.round[0] && j % 4 == 3)) |->
          enter_pixels[0][0][j] == '0 && enter_pixels[1][0][j] == '0;
    endproperty
    a_forced_zero :
    assert property (p_forced_zero);
  end
`endif

endmodule
