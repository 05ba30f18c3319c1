// INT8 output transform

module pnp_acc_intx
  import pnp_pkg::*;
  import pnp_acc_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_clear,
    input  logic                            i_valid,
    input  drow_t                           i_head,
    output logic                            o_pop,
    output logic                            o_valid,
    output acc_t  [DRAIN_PX-1:0][LANES-1:0] o_data,
    output logic  [    OX_W-1:0]            o_x,
    output logic  [    OY_W-1:0]            o_y,
    output logic                            o_quad,
    output logic                            o_first,
    output logic                            o_last,
    output logic  [ JOBQ_AW-1:0]            o_slot,
    input  logic                            i_ready,
    output logic                            o_busy
);

  localparam int unsigned BEATS_PER_ROW = GROUPS / DRAIN_PX;
  localparam int unsigned BEAT_AW = $clog2(BEATS_PER_ROW);

  localparam int unsigned S2_ROWS = 3;

  localparam int unsigned XF_W = ACC_W + 2;
  typedef logic signed [XF_W-1:0] xf_t;
  typedef xf_t [2*DRAIN_PX-1:0][LANES-1:0] xf_row_t;

  logic [BEAT_AW-1:0] beat_r;
  logic [S2_ROWS-1:0] s2_row_r;
  logic head_quad;
  logic head_s2;
  xf_t [3:0][LANES-1:0] s2_col;
  logic x1_valid_r;
  xf_row_t x1_data_r;
  logic [OX_W-1:0] x1_x_r;
  logic [OY_W-1:0] x1_y_r;
  logic x1_quad_r;
  logic x1_sparse_r;
  logic x1_s2_r;
  logic x1_line_r;
  logic x1_first_r;
  logic x1_last_r;
  logic [JOBQ_AW-1:0] x1_slot_r;
  logic x1_load;
  logic x1_ready;
  xf_row_t x1_data;
  logic x2_valid_r;
  acc_t [DRAIN_PX-1:0][LANES-1:0] x2_data_r;
  logic [OX_W-1:0] x2_x_r;
  logic [OY_W-1:0] x2_y_r;
  logic x2_quad_r;
  logic x2_first_r;
  logic x2_last_r;
  logic [JOBQ_AW-1:0] x2_slot_r;
  logic x2_load;
  logic x2_ready;
  xf_t [DRAIN_PX-1:0][LANES-1:0] x2_sum;
  acc_t [DRAIN_PX-1:0][LANES-1:0] x2_data;

  // Stage one, column pass
  // A stride-2 tile gives one output row a beat, so its column pass takes row s2_row_r of
  // A'^T. The one-hot row register keeps the row choice out of the adders' path. It rests
  // at row 0, whose sums M0+M1+M2 also start the F(2x2) column pass.
  // The stride-2 sums T0..T3 are placed as T0, T1, T2, 0 and T1, T2, T3, so that the F(2x2)
  // row pass of stage two, the unit's longest path, gives the three pixels unchanged.
  assign head_quad = i_head.form inside {FORM_QUAD, FORM_SPARSE};
  assign head_s2 = i_head.form == FORM_S2;
  assign x2_ready = ~x2_valid_r | i_ready;
  assign x1_ready = ~x1_valid_r | x2_ready;
  assign x1_load = i_valid & x1_ready;
  assign o_pop = x1_load & (head_quad | (head_s2 ? s2_row_r[S2_ROWS-1] :
      (beat_r == BEAT_AW'(BEATS_PER_ROW - 1))));

  // Form the column pass
  always_comb begin
    for (int c = 0; c < 4; c++) begin
      for (int l = 0; l < LANES; l++) begin
        xf_t m0;
        xf_t m1;
        xf_t m2;
        xf_t m3;
        xf_t left;
        xf_t right;
        m0 = XF_W'(i_head.data[c][l]);
        m1 = XF_W'(i_head.data[4+c][l]);
        m2 = XF_W'(i_head.data[8+c][l]);
        m3 = XF_W'(i_head.data[12+c][l]);
        left = ({XF_W{s2_row_r[0]}} & m0) | ({XF_W{s2_row_r[1]}} & ~m2) |
            ({XF_W{s2_row_r[2]}} & m2);
        right = ({XF_W{s2_row_r[0]}} & m2) | ({XF_W{s2_row_r[2]}} & m3);
        s2_col[c][l] = m1 + left + right + XF_W'(s2_row_r[1]);
      end
    end
  end

  always_comb begin
    x1_data = '0;
    if (head_quad || head_s2) begin
      for (int c = 0; c < 4; c++) begin
        x1_data[c] = s2_col[c];
      end
    end
    if (head_s2) begin
      x1_data[3] = '0;
      for (int c = 0; c < 3; c++) begin
        x1_data[4+c] = s2_col[1+c];
      end
    end
    if (head_quad) begin
      for (int c = 0; c < 4; c++) begin
        for (int l = 0; l < LANES; l++) begin
          x1_data[4+c][l] = XF_W'(i_head.data[4+c][l]) - XF_W'(i_head.data[8+c][l])
              - XF_W'(i_head.data[12+c][l]);
        end
      end
    end
    if (!head_quad && !head_s2) begin
      for (int p = 0; p < DRAIN_PX; p++) begin
        for (int l = 0; l < LANES; l++) begin
          x1_data[p][l] = XF_W'(i_head.data[DRAIN_PX*beat_r+p][l]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
      s2_row_r <= S2_ROWS'(1);
      x1_valid_r <= 1'b0;
    end else if (i_clear) begin
      beat_r <= '0;
      s2_row_r <= S2_ROWS'(1);
      x1_valid_r <= 1'b0;
    end else begin
      if (x1_load && !head_quad) begin
        beat_r <= o_pop ? '0 : beat_r + 1'b1;
      end
      if (x1_load && head_s2) begin
        s2_row_r <= o_pop ? S2_ROWS'(1) : {s2_row_r[S2_ROWS-2:0], 1'b0};
      end
      if (x1_ready) begin
        x1_valid_r <= x1_load;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (x1_load) begin
      x1_data_r <= x1_data;
      x1_x_r <= i_head.ox + OX_W'((head_quad || head_s2) ? 0 : DRAIN_PX * beat_r);
      x1_y_r <= i_head.oy + OY_W'(head_s2 ? beat_r : 0);
      x1_quad_r <= head_quad;
      x1_sparse_r <= i_head.form == FORM_SPARSE;
      x1_s2_r <= head_s2;
      x1_line_r <= !head_quad && !head_s2;
      x1_first_r <= i_head.first & (head_quad | (beat_r == '0));
      x1_last_r <= i_head.last & o_pop;
      x1_slot_r <= i_head.slot;
    end
  end

  // Row pass, divide by 4
  // Sparse weights carry no factor of four, so their sums keep it. The specification bounds
  // them to 36 bits signed, so they are truncated without a clamp.
  always_comb begin
    for (int r = 0; r < 2; r++) begin
      for (int l = 0; l < LANES; l++) begin
        x2_sum[2*r][l]   = x1_data_r[4*r][l] + x1_data_r[4*r+1][l] + x1_data_r[4*r+2][l];
        x2_sum[2*r+1][l] = x1_data_r[4*r+1][l] - x1_data_r[4*r+2][l] - x1_data_r[4*r+3][l];
      end
    end
    for (int p = 0; p < DRAIN_PX; p++) begin
      for (int l = 0; l < LANES; l++) begin
        x2_data[p][l] = x1_sparse_r ? ACC_W'(x2_sum[p][l]) : ACC_W'(x2_sum[p][l] >>> 2);
      end
    end

    if (x1_s2_r) begin
      x2_data[3] = '0;
    end
    if (x1_line_r) begin
      for (int p = 0; p < DRAIN_PX; p++) begin
        for (int l = 0; l < LANES; l++) begin
          x2_data[p][l] = ACC_W'(x1_data_r[p][l]);
        end
      end
    end
  end

  assign x2_load = x1_valid_r & x2_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x2_valid_r <= 1'b0;
    end else if (i_clear) begin
      x2_valid_r <= 1'b0;
    end else if (x2_ready) begin
      x2_valid_r <= x1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (x2_load) begin
      x2_data_r <= x2_data;
      x2_x_r <= x1_x_r;
      x2_y_r <= x1_y_r;
      x2_quad_r <= x1_quad_r;
      x2_first_r <= x1_first_r;
      x2_last_r <= x1_last_r;
      x2_slot_r <= x1_slot_r;
    end
  end

  assign o_valid = x2_valid_r;
  assign o_data = x2_data_r;
  assign o_x = x2_x_r;
  assign o_y = x2_y_r;
  assign o_quad = x2_quad_r;
  assign o_first = x2_first_r;
  assign o_last = x2_last_r;
  assign o_slot = x2_slot_r;
  assign o_busy = x1_valid_r | x2_valid_r;

`ifndef SYNTHESIS
  // Check beats hold while stalled
  property p_beat_hold;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) o_valid && !i_ready |=> o_valid && $stable(
        o_data
    ) && $stable(
        {o_x, o_y, o_quad, o_first, o_last, o_slot}
    );
  endproperty
  a_beat_hold :
  assert property (p_beat_hold);

  // Check INT8 forms only
  property p_int_form;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_valid |-> i_head.form inside {FORM_LINE, FORM_QUAD, FORM_S2, FORM_SPARSE};
  endproperty
  a_int_form :
  assert property (p_int_form);

  // Check the stride-2 row register
  property p_s2_row;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    head_s2 ? s2_row_r == S2_ROWS'(1 << beat_r) : s2_row_r == S2_ROWS'(1);
  endproperty
  a_s2_row :
  assert property (p_s2_row);

  // Check sparse outputs fit the accumulator width
  function automatic logic sparse_fits(input xf_t [DRAIN_PX-1:0][LANES-1:0] sums);
    for (int p = 0; p < DRAIN_PX; p++) begin
      for (int l = 0; l < LANES; l++) begin
        if (sums[p][l] != xf_t'(acc_t'(sums[p][l]))) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  property p_sparse_fit;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) x1_valid_r && x1_sparse_r |-> sparse_fits(
        x2_sum
    );
  endproperty
  a_sparse_fit :
  assert property (p_sparse_fit);
`endif

endmodule
