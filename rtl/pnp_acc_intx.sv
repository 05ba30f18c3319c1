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

  localparam int unsigned XF_W = ACC_W + 2;
  typedef logic signed [XF_W-1:0] xf_t;
  typedef xf_t [2*DRAIN_PX-1:0][LANES-1:0] xf_row_t;

  logic [BEAT_AW-1:0] beat_r;
  logic x1_valid_r;
  xf_row_t x1_data_r;
  logic [OX_W-1:0] x1_x_r;
  logic [OY_W-1:0] x1_y_r;
  logic x1_quad_r;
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
  acc_t [DRAIN_PX-1:0][LANES-1:0] x2_data;

  // Stage one: pick a row beat, or the column pass of A^T M A
  assign x2_ready = ~x2_valid_r | i_ready;
  assign x1_ready = ~x1_valid_r | x2_ready;
  assign x1_load = i_valid & x1_ready;
  assign o_pop = x1_load & ((i_head.form == FORM_QUAD) | (beat_r == BEAT_AW'(BEATS_PER_ROW - 1)));

  always_comb begin
    x1_data = '0;
    if (i_head.form == FORM_QUAD) begin
      for (int c = 0; c < 4; c++) begin
        for (int l = 0; l < LANES; l++) begin
          x1_data[c][l] = XF_W'(i_head.data[c][l]) + XF_W'(i_head.data[4+c][l])
              + XF_W'(i_head.data[8+c][l]);
          x1_data[4+c][l] = XF_W'(i_head.data[4+c][l]) - XF_W'(i_head.data[8+c][l])
              - XF_W'(i_head.data[12+c][l]);
        end
      end
    end else begin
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
      x1_valid_r <= 1'b0;
    end else if (i_clear) begin
      beat_r <= '0;
      x1_valid_r <= 1'b0;
    end else begin
      if (x1_load && i_head.form != FORM_QUAD) begin
        beat_r <= beat_r + 1'b1;
      end
      if (x1_ready) begin
        x1_valid_r <= x1_load;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (x1_load) begin
      x1_data_r <= x1_data;
      x1_x_r <= i_head.ox + OX_W'((i_head.form == FORM_QUAD) ? 0 : DRAIN_PX * beat_r);
      x1_y_r <= i_head.oy;
      x1_quad_r <= i_head.form == FORM_QUAD;
      x1_first_r <= i_head.first & ((i_head.form == FORM_QUAD) | (beat_r == '0));
      x1_last_r <= i_head.last & o_pop;
      x1_slot_r <= i_head.slot;
    end
  end

  // Stage two: the row pass of A^T M A, then the exact division by 4
  always_comb begin
    logic signed [XF_W-1:0] y;
    for (int r = 0; r < 2; r++) begin
      for (int l = 0; l < LANES; l++) begin
        y = x1_data_r[4*r][l] + x1_data_r[4*r+1][l] + x1_data_r[4*r+2][l];
        x2_data[2*r][l] = ACC_W'(y >>> 2);
        y = x1_data_r[4*r+1][l] - x1_data_r[4*r+2][l] - x1_data_r[4*r+3][l];
        x2_data[2*r+1][l] = ACC_W'(y >>> 2);
      end
    end
    if (!x1_quad_r) begin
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
  // A beat holds while the post-processing stalls
  property p_beat_hold;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) o_valid && !i_ready |=> o_valid && $stable(
        o_data
    ) && $stable(
        {o_x, o_y, o_quad, o_first, o_last, o_slot}
    );
  endproperty
  a_beat_hold :
  assert property (p_beat_hold);

  // A head row of another form never reaches this transform
  property p_int_form;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_valid |-> i_head.form inside {FORM_LINE, FORM_QUAD};
  endproperty
  a_int_form :
  assert property (p_int_form);
`endif

endmodule
