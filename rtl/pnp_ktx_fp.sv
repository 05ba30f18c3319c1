// Kernel transform FP16 set builder

module pnp_ktx_fp
  import pnp_pkg::*;
  import pnp_ktx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_pass_valid,
    input pass_t i_pass,
    input raw_t i_raw,
    input logic i_sum_room,
    output logic o_pass_start,
    output logic o_pass_done,
    output logic o_valid,
    output logic [3:0] o_group,
    output logic o_all,
    output logic o_last,
    output wset_t o_data,
    output logic o_sum_clear,
    output logic o_sum_last,
    output logic o_buffer,
    input logic i_ready,
    input logic i_clear,
    output logic o_empty
);

  localparam int unsigned GROUP_W = 4;
  localparam int unsigned POS_W = 6;
  localparam int unsigned WINO4_SIDE = 6;
  localparam int unsigned HALF_LANES = LANES / 2;

  typedef logic [GROUP_W-1:0] group_t;

  // Item settings
  typedef struct packed {
    logic valid;
    logic half;
    group_t group;
    logic all;
    logic last;
    logic sum_clear;
    logic sum_last;
    logic buffer;
    logic [1:0] sixths;
    logic signed [3:0] scale;
    logic [LANES-1:0] in_mask;
    logic depthwise;
  } item_t;

  logic winograd;
  group_t last_group;
  logic half_r;
  group_t group_r;
  logic issue;
  logic advance;
  logic [POS_W-1:0] position;
  logic [2:0] row_index;
  logic [2:0] col_index;
  trow_fp_t row;
  trow_fp_t col;
  term_coefs_t term_coef;
  item_t item;
  item_t [FP_STAGES:1] item_r;
  kernel16_t [FP_UNITS-1:0] kernel;
  logic [FP_UNITS-1:0] lane_zero;
  opnd_t [FP_UNITS-1:0] lane_value;
  opnd_t [FP_UNITS-1:0] low_half_r;

  // Walk the groups in halves
  assign winograd = (i_pass.mode inside {MODE_WINO2, MODE_WINO4});
  always_comb begin
    if (i_pass.mode == MODE_WINO4) begin
      last_group = (i_pass.round == 2'd2) ? group_t'(3) : group_t'(GROUPS - 1);
    end else if (i_pass.mode == MODE_WINO2) begin
      last_group = group_t'(GROUPS - 1);
    end else begin
      last_group = '0;
    end
  end

  assign issue = i_pass_valid && advance && ((group_r != '0) || half_r || !i_pass.sum_last
      || i_sum_room);
  assign o_pass_start = issue && (group_r == '0) && !half_r;
  assign o_pass_done = issue && half_r && (group_r == last_group);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      half_r  <= 1'b0;
      group_r <= '0;
    end else if (issue) begin
      half_r <= !half_r;
      if (half_r) begin
        group_r <= (group_r == last_group) ? '0 : group_r + group_t'(1);
      end
    end
  end

  // Locate the position
  always_comb begin
    position  = POS_W'(i_pass.round) * POS_W'(GROUPS) + POS_W'(group_r);
    row_index = '0;
    for (int r = 1; r < WINO4_SIDE; r++) begin
      if (position >= POS_W'(r * WINO4_SIDE)) row_index = 3'(r);
    end
    col_index = 3'(position - POS_W'(row_index) * POS_W'(WINO4_SIDE));
    if (i_pass.mode == MODE_WINO2) begin
      row_index = {1'b0, group_r[3:2]};
      col_index = {1'b0, group_r[1:0]};
    end
    row = transform_row(i_pass.mode, row_index);
    col = transform_row(i_pass.mode, col_index);
    if (i_pass.stride2) begin
      row = phase_row(i_pass.round[1], group_r[3:2]);
      col = phase_row(i_pass.round[0], group_r[1:0]);
    end
    for (int k = 0; k < 3; k++) begin
      for (int l = 0; l < 3; l++) begin
        term_coef[k*3+l].nonzero = row.coef[k].nonzero && col.coef[l].nonzero;
        term_coef[k*3+l].negative = row.coef[k].negative ^ col.coef[l].negative;
        term_coef[k*3+l].shift = 3'(row.coef[k].shift) + 3'(col.coef[l].shift);
      end
    end
  end

  always_comb begin
    item.valid = 1'b1;
    item.half = half_r;
    item.group = group_r;
    item.all = !winograd;
    item.last = (group_r == last_group);
    item.sum_clear = i_pass.sum_clear;
    item.sum_last = i_pass.sum_last;
    item.buffer = i_pass.buffer;
    item.sixths = 2'(row.sixth) + 2'(col.sixth);
    item.scale = 4'(row.scale) + 4'(col.scale);
    item.in_mask = i_pass.in_mask;
    item.depthwise = (i_pass.mode == MODE_DW);
  end

  // Pick each lane's nine values
  // Direct modes place the one tap at g[0][0], and stride-2 passes force padding taps to +0.
  always_comb begin
    for (int u = 0; u < FP_UNITS; u++) begin
      kernel[u] = '0;
      for (int h = 0; h < 2; h++) begin
        int k;
        int o;
        k = h * FP_UNITS + u;
        o = k / LANES;
        if (half_r == h[0]) begin
          case (i_pass.mode)
            MODE_WINO2, MODE_WINO4: begin
              for (int t = 0; t < TAPS; t++) begin
                kernel[u][t] = {i_raw[2*(k*TAPS+t)+1], i_raw[2*(k*TAPS+t)]};
                if (i_pass.stride2 && padding_tap(i_pass.round, t)) begin
                  kernel[u][t] = '0;
                end
              end
            end
            MODE_CONV1, MODE_MATMUL: begin
              kernel[u][0] = {i_raw[2*k+1], i_raw[2*k]};
            end
            MODE_DW: begin
              for (int t = 0; t < TAPS; t++) begin
                if (i_pass.tap == 4'(t)) begin
                  kernel[u][0] = {i_raw[2*(o*TAPS+t)+1], i_raw[2*(o*TAPS+t)]};
                end
              end
            end
            default: begin
              for (int t = 0; t < TAPS; t++) begin
                if (i_pass.tap == 4'(t)) begin
                  kernel[u][0] = {i_raw[2*(k*TAPS+t)+1], i_raw[2*(k*TAPS+t)]};
                end
              end
            end
          endcase
        end
      end
    end
  end

  // Advance all stages together
  assign advance = !(item_r[FP_STAGES].valid && item_r[FP_STAGES].half && !i_ready);

  always_ff @(posedge i_clk) begin
    if (advance) begin
      item_r[1] <= item;
      item_r[1].valid <= issue;
      for (int s = 2; s <= FP_STAGES; s++) begin
        item_r[s] <= item_r[s-1];
      end
    end
    if (!i_rst_n || i_clear) begin
      for (int s = 1; s <= FP_STAGES; s++) begin
        item_r[s].valid <= 1'b0;
      end
    end
  end

  // Zero unused and off-diagonal lanes
  always_comb begin
    for (int u = 0; u < FP_UNITS; u++) begin
      int o;
      int i;
      o = (item_r[FP_STAGES-1].half ? HALF_LANES : 0) + u / LANES;
      i = u % LANES;
      lane_zero[u] = !item_r[FP_STAGES-1].in_mask[i] || (item_r[FP_STAGES-1].depthwise && (o != i));
    end
  end

  for (genvar u = 0; u < FP_UNITS; u++) begin : g_lane
    pnp_ktx_lane u_lane (
        .i_clk    (i_clk),
        .i_advance(advance),
        .i_kernel (kernel[u]),
        .i_coef   (term_coef),
        .i_sixths (item_r[4].sixths),
        .i_scale  (item_r[4].scale),
        .i_divide (item_r[5].sixths != 2'd0),
        .i_zero   (lane_zero[u]),
        .o_value  (lane_value[u])
    );
  end

  // Hold the first half
  always_ff @(posedge i_clk) begin
    if (advance && item_r[FP_STAGES].valid && !item_r[FP_STAGES].half) begin
      low_half_r <= lane_value;
    end
  end

  assign o_valid = item_r[FP_STAGES].valid && item_r[FP_STAGES].half;
  assign o_group = item_r[FP_STAGES].group;
  assign o_all = item_r[FP_STAGES].all;
  assign o_last = item_r[FP_STAGES].last;
  assign o_sum_clear = item_r[FP_STAGES].sum_clear;
  assign o_sum_last = item_r[FP_STAGES].sum_last;
  assign o_buffer = item_r[FP_STAGES].buffer;
  assign o_data = wset_t'({lane_value, low_half_r});

  always_comb begin
    o_empty = 1'b1;
    for (int s = 1; s <= FP_STAGES; s++) begin
      if (item_r[s].valid) o_empty = 1'b0;
    end
  end

  // The builder is chosen by the format, so it needs no copy of it, and FP16 has no sparse sets
  logic unused_pass;
  assign unused_pass = ^{i_pass.fp16, i_pass.sparse, i_pass.pair_mask};

  // Assertions
`ifndef SYNTHESIS
  a_halves_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) o_valid |-> $past(
      item_r[FP_STAGES].valid && !item_r[FP_STAGES].half, 1
  ) || $past(
      !advance
  ));

  a_pass_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      ((group_r != '0) || half_r) |-> i_pass_valid);

  a_round_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pass_valid && (i_pass.mode == MODE_WINO4) |-> i_pass.round <= 2'd2);

  logic phase_reads_ok;

  // Check stride-2 tap reads
  always_comb begin
    phase_reads_ok = 1'b1;
    for (int t = 0; t < TAPS; t++) begin
      if (term_coef[t].nonzero && !phase_tap(i_pass.round, t)) begin
        if (!padding_tap(i_pass.round, t)) begin
          phase_reads_ok = 1'b0;
        end
        for (int u = 0; u < FP_UNITS; u++) begin
          if (kernel[u][t] != '0) phase_reads_ok = 1'b0;
        end
      end
    end
  end

  a_phase_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      issue && i_pass.stride2 |-> phase_reads_ok && (i_pass.mode == MODE_WINO2));
`endif

endmodule
