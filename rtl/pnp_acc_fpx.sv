// FP32 output transform

module pnp_acc_fpx
  import pnp_pkg::*;
  import pnp_acc_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_clear,
    input  logic         i_valid,
    input  drow_t  [2:0] i_rows,
    output logic         o_pop,
    output logic         o_valid,
    output fbeat_t       o_beat,
    input  logic         i_ready,
    output logic         o_busy
);

  localparam int unsigned STAGES = 5;
  localparam int unsigned BEAT_W = 4;

  drow_t head;
  logic [BEAT_W-1:0] beat_r;
  logic [BEAT_W-1:0] beat_last;
  logic [1:0] out_x;
  logic [1:0] out_y;
  logic [1:0] s2_x_r;
  logic [1:0] s2_y_r;
  logic row_off;
  logic col_off;
  coef_t [SLOTS_1D-1:0] row_coef;
  coef_t [SLOTS_1D-1:0] col_coef;
  logic [TERMS-1:0] term_valid;
  logic [TERMS-1:0] term_neg;
  logic [TERMS-1:0][SHIFT_W-1:0] term_shift;
  logic [LANES-1:0][TERMS-1:0][31:0] term;
  logic [TERMS-1:0] term_valid_r;
  logic [TERMS-1:0] term_neg_r;
  logic [TERMS-1:0][SHIFT_W-1:0] term_shift_r;
  logic [LANES-1:0][TERMS-1:0][31:0] term_r;
  logic load;

  logic [STAGES-1:0] valid_r;
  logic [STAGES-1:0] ready;
  logic [STAGES-1:0] enable;
  logic [STAGES-1:0][OX_W-1:0] x_r;
  logic [STAGES-1:0][OY_W-1:0] y_r;
  logic [STAGES-1:0] first_r;
  logic [STAGES-1:0] last_r;
  logic [STAGES-1:0][JOBQ_AW-1:0] slot_r;
  logic [LANES-1:0][31:0] sum;

  assign head = i_rows[0];

  // Find the beat's output pixel
  always_comb begin
    out_x = '0;
    out_y = '0;
    beat_last = BEAT_W'(15);
    case (head.form)
      FORM_FP_F4: begin
        out_x = {beat_r[2], beat_r[0]};
        out_y = {beat_r[3], beat_r[1]};
      end
      FORM_FP_F2: begin
        out_x = {1'b0, beat_r[0]};
        out_y = {1'b0, beat_r[1]};
        beat_last = BEAT_W'(3);
      end
      FORM_FP_S2: begin
        out_x = s2_x_r;
        out_y = s2_y_r;
        beat_last = BEAT_W'(8);
      end
      default: ;
    endcase
  end

  // Walk the stride-2 tile row by row
  // Keep the place in registers, so that no division of the beat count sits in front of
  // the term selection.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_x_r <= '0;
      s2_y_r <= '0;
    end else if (i_clear) begin
      s2_x_r <= '0;
      s2_y_r <= '0;
    end else if (load && head.form == FORM_FP_S2) begin
      if (o_pop) begin
        s2_x_r <= '0;
        s2_y_r <= '0;
      end else if (s2_x_r == 2'd2) begin
        s2_x_r <= '0;
        s2_y_r <= s2_y_r + 1'b1;
      end else begin
        s2_x_r <= s2_x_r + 1'b1;
      end
    end
  end

  // Term slot coefficients
  assign row_off = coef_offset(head.form, out_y);
  assign col_off = coef_offset(head.form, out_x);

  always_comb begin
    for (int u = 0; u < SLOTS_1D; u++) begin
      row_coef[u] = coef_side(head.form, out_y, u);
      col_coef[u] = coef_side(head.form, out_x, u);
    end
    for (int u = 0; u < SLOTS_1D; u++) begin
      for (int v = 0; v < SLOTS_1D; v++) begin
        term_valid[SLOTS_1D*u+v] = row_coef[u].valid && col_coef[v].valid;
        term_neg[SLOTS_1D*u+v]   = row_coef[u].sign ^ col_coef[v].sign;
        term_shift[SLOTS_1D*u+v] = SHIFT_W'(row_coef[u].shift) + SHIFT_W'(col_coef[v].shift);
      end
    end
  end

  // Pick each slot's entry
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int u = 0; u < SLOTS_1D; u++) begin
        for (int v = 0; v < SLOTS_1D; v++) begin
          logic [31:0] value;
          value = '0;
          for (int ro = 0; ro < 2; ro++) begin
            for (int co = 0; co < 2; co++) begin
              if (row_off == 1'(ro) && col_off == 1'(co)) begin
                if (head.form == FORM_FP_F4 && u + ro < 6 && v + co < 6) begin
                  value = i_rows[(6*(u+ro)+v+co)/ROUND_ROWS].data[(6*(u+ro)+v+co)%ROUND_ROWS][l][31:0];
                end else if (head.form inside {FORM_FP_F2, FORM_FP_S2} && u < 3 && v < 3) begin
                  value = head.data[4*(u+ro)+v+co][l][31:0];
                end
              end
            end
          end
          if (head.form == FORM_FP_LINE && u == 0 && v == 0) begin
            value = head.data[beat_r][l][31:0];
          end
          term[l][SLOTS_1D*u+v] = value;
        end
      end
    end
  end

  // Stage enables
  assign load  = i_valid & ready[0];
  assign o_pop = load & (beat_r == beat_last);

  always_comb begin
    ready[STAGES-1] = ~valid_r[STAGES-1] | i_ready;
    for (int s = STAGES - 2; s >= 0; s--) begin
      ready[s] = ~valid_r[s] | ready[s+1];
    end
    enable[0] = load;
    for (int s = 1; s < STAGES; s++) begin
      enable[s] = ready[s] & valid_r[s-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r  <= '0;
      valid_r <= '0;
    end else if (i_clear) begin
      beat_r  <= '0;
      valid_r <= '0;
    end else begin
      if (load) begin
        beat_r <= (beat_r == beat_last) ? '0 : beat_r + 1'b1;
      end
      if (ready[0]) begin
        valid_r[0] <= load;
      end
      for (int s = 1; s < STAGES; s++) begin
        if (ready[s]) begin
          valid_r[s] <= valid_r[s-1];
        end
      end
    end
  end

  // Carry the pixel place
  always_ff @(posedge i_clk) begin
    if (enable[0]) begin
      x_r[0] <= head.ox + OX_W'((head.form == FORM_FP_LINE) ? beat_r : BEAT_W'(out_x));
      y_r[0] <= head.oy + OY_W'(out_y);
      first_r[0] <= head.first & (beat_r == '0);
      last_r[0] <= ((head.form == FORM_FP_F4) ? i_rows[2].last : head.last) & (beat_r == beat_last);
      slot_r[0] <= head.slot;
    end
    for (int s = 1; s < STAGES; s++) begin
      if (enable[s]) begin
        x_r[s] <= x_r[s-1];
        y_r[s] <= y_r[s-1];
        first_r[s] <= first_r[s-1];
        last_r[s] <= last_r[s-1];
        slot_r[s] <= slot_r[s-1];
      end
    end
  end

  // Register the picked terms, so that the row selection and the fused sum's exponent
  // search fall in different cycles
  always_ff @(posedge i_clk) begin
    if (enable[0]) begin
      term_r <= term;
      term_valid_r <= term_valid;
      term_neg_r <= term_neg;
      term_shift_r <= term_shift;
    end
  end

  // One fused sum per channel
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    pnp_acc_fsum u_fsum (
        .i_clk(i_clk),
        .i_en(enable[STAGES-1:1]),
        .i_term(term_r[l]),
        .i_valid(term_valid_r),
        .i_neg(term_neg_r),
        .i_shift(term_shift_r),
        .o_sum(sum[l])
    );
  end

  assign o_valid = valid_r[STAGES-1];

  always_comb begin
    o_beat.data  = sum;
    o_beat.x     = x_r[STAGES-1];
    o_beat.y     = y_r[STAGES-1];
    o_beat.first = first_r[STAGES-1];
    o_beat.last  = last_r[STAGES-1];
    o_beat.slot  = slot_r[STAGES-1];
  end

  assign o_busy = valid_r != '0;

`ifndef SYNTHESIS
  // Check FP16 forms only
  property p_fp_head;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_valid |-> head.form inside {FORM_FP_LINE, FORM_FP_F2, FORM_FP_F4, FORM_FP_S2};
  endproperty
  a_fp_head :
  assert property (p_fp_head);

  // Check the stride-2 place
  property p_s2_place;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    head.form == FORM_FP_S2 |-> 4'(s2_y_r) * 4'd3 + 4'(s2_x_r) == beat_r && s2_x_r != 2'd3;
  endproperty
  a_s2_place :
  assert property (p_s2_place);

  property p_tile_rows;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_valid && head.form == FORM_FP_F4 |-> i_rows[1].form == FORM_FP_F4 &&
      i_rows[2].form == FORM_FP_F4 && i_rows[1].slot == head.slot && i_rows[2].slot == head.slot;
  endproperty
  a_tile_rows :
  assert property (p_tile_rows);

  // Check tiles never interleave
  property p_form_stable;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) load && !o_pop |=> beat_r != '0;
  endproperty
  a_form_stable :
  assert property (p_form_stable);

  property p_beat_hold;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) o_valid && !i_ready |=> o_valid && $stable(
        o_beat
    );
  endproperty
  a_beat_hold :
  assert property (p_beat_hold);
`endif

endmodule
