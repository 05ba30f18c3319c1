// Input transform INT8 window select

module pnp_itx_window
  import pnp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input step_t i_step,
    input spad_word_t [ITX_PORTS-1:0] i_window,
    input logic i_clear,
    output logic o_v_valid,
    output step_t o_v_step,
    output vin_t o_v_data,
    output vpair_t o_v_pair
);

  localparam int unsigned PIXEL_W = 8;
  localparam int unsigned HALF_W = SPAD_WW / 2;
  localparam int unsigned WINO_SIZE = 4;
  localparam int unsigned SLOT_W = $clog2(ITX_PORTS);

  typedef logic signed [PIXEL_W-1:0] pixel_t;

  logic wino;
  logic phase;
  logic parity;
  logic [GROUPS-1:0] forced;
  pixel_t [GROUPS-1:0][LANES-1:0] pixels;
  elem_t [GROUPS-1:0][LANES-1:0] rows_done;
  elem_t [GROUPS-1:0][LANES-1:0] transformed;
  elem_t [GROUPS-1:0][LANES-1:0] data;
  logic v_valid_r;
  step_t v_step_r;
  elem_t [GROUPS-1:0][LANES-1:0] v_data_r;

  // Second block of a sparse pair
  logic sparse;
  logic [LANES-1:0] pair_mask;
  pixel_t [GROUPS-1:0][LANES-1:0] pair_pixels;
  elem_t [GROUPS-1:0][LANES-1:0] pair_rows_done;
  elem_t [GROUPS-1:0][LANES-1:0] pair_transformed;
  vpair_t v_pair_r;

  assign wino   = (i_step.mode == MODE_WINO2);
  assign phase  = wino & i_step.stride2;
  assign parity = phase ? i_step.round[0] : i_step.ix[0];

  // Zero forced phase-tile slots
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      forced[g] = phase & ((i_step.round[1] & (g / WINO_SIZE == WINO_SIZE - 1)) |
                           (i_step.round[0] & (g % WINO_SIZE == WINO_SIZE - 1)));
    end
  end

  // Pick each group's pixel
  // A phase tile takes slot g and the pixel of its own parity.
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      logic [  SLOT_W:0] offset;
      logic [SLOT_W-1:0] slot;
      if (phase) begin
        offset = (SLOT_W + 1)'(parity);
        slot   = SLOT_W'(g);
      end else if (wino) begin
        offset = (SLOT_W + 1)'(g % WINO_SIZE) + (SLOT_W + 1)'(parity);
        slot   = SLOT_W'((g / WINO_SIZE) * WINO_SIZE) + SLOT_W'(offset >> 1);
      end else if (i_step.stride2) begin
        offset = (SLOT_W + 1)'(2 * g) + (SLOT_W + 1)'(parity);
        slot   = SLOT_W'(offset >> 1);
      end else begin
        offset = (SLOT_W + 1)'(g) + (SLOT_W + 1)'(parity);
        slot   = SLOT_W'(offset >> 1);
      end
      for (int i = 0; i < LANES; i++) begin
        pixels[g][i] = (i_step.lane_mask[i] && !forced[g]) ?
            i_window[slot][offset[0]*HALF_W+i*PIXEL_W+:PIXEL_W] : '0;
      end
    end
  end

  // Transform the 4x4 tile
  // A phase tile takes B^T with its last row negated.
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      for (int c = 0; c < WINO_SIZE; c++) begin
        rows_done[0*WINO_SIZE+c][i] = elem_t'(pixels[0*WINO_SIZE+c][i]) -
            elem_t'(pixels[2*WINO_SIZE+c][i]);
        rows_done[1*WINO_SIZE+c][i] = elem_t'(pixels[1*WINO_SIZE+c][i]) +
            elem_t'(pixels[2*WINO_SIZE+c][i]);
        rows_done[2*WINO_SIZE+c][i] = elem_t'(pixels[2*WINO_SIZE+c][i]) -
            elem_t'(pixels[1*WINO_SIZE+c][i]);
        rows_done[3*WINO_SIZE+c][i] = phase ?
            elem_t'(pixels[3*WINO_SIZE+c][i]) - elem_t'(pixels[1*WINO_SIZE+c][i]) :
            elem_t'(pixels[1*WINO_SIZE+c][i]) - elem_t'(pixels[3*WINO_SIZE+c][i]);
      end
      for (int r = 0; r < WINO_SIZE; r++) begin
        transformed[r*WINO_SIZE+0][i] = rows_done[r*WINO_SIZE+0][i] - rows_done[r*WINO_SIZE+2][i];
        transformed[r*WINO_SIZE+1][i] = rows_done[r*WINO_SIZE+1][i] + rows_done[r*WINO_SIZE+2][i];
        transformed[r*WINO_SIZE+2][i] = rows_done[r*WINO_SIZE+2][i] - rows_done[r*WINO_SIZE+1][i];
        transformed[r*WINO_SIZE+3][i] = phase ?
            rows_done[r*WINO_SIZE+3][i] - rows_done[r*WINO_SIZE+1][i] :
            rows_done[r*WINO_SIZE+1][i] - rows_done[r*WINO_SIZE+3][i];
      end
    end
  end

  // Pick the pair's pixels
  // A sparse step has an even column, so pixel c of row r lies in slot 4*r + 2 + c/2.
  assign sparse = wino & ~phase & ~i_step.fp16 & i_step.sparse;
  assign pair_mask = sparse ? i_step.pair_mask : '0;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int i = 0; i < LANES; i++) begin
        pair_pixels[g][i] = pair_mask[i] ?
            i_window[(g/WINO_SIZE)*WINO_SIZE+2+(g%WINO_SIZE)/2][(g%2)*HALF_W+i*PIXEL_W+:PIXEL_W] :
            '0;
      end
    end
  end

  // Transform the pair's tile
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      for (int c = 0; c < WINO_SIZE; c++) begin
        pair_rows_done[0*WINO_SIZE+c][i] = elem_t'(pair_pixels[0*WINO_SIZE+c][i]) -
            elem_t'(pair_pixels[2*WINO_SIZE+c][i]);
        pair_rows_done[1*WINO_SIZE+c][i] = elem_t'(pair_pixels[1*WINO_SIZE+c][i]) +
            elem_t'(pair_pixels[2*WINO_SIZE+c][i]);
        pair_rows_done[2*WINO_SIZE+c][i] = elem_t'(pair_pixels[2*WINO_SIZE+c][i]) -
            elem_t'(pair_pixels[1*WINO_SIZE+c][i]);
        pair_rows_done[3*WINO_SIZE+c][i] = elem_t'(pair_pixels[1*WINO_SIZE+c][i]) -
            elem_t'(pair_pixels[3*WINO_SIZE+c][i]);
      end
      for (int r = 0; r < WINO_SIZE; r++) begin
        pair_transformed[r*WINO_SIZE+0][i] = pair_rows_done[r*WINO_SIZE+0][i] -
            pair_rows_done[r*WINO_SIZE+2][i];
        pair_transformed[r*WINO_SIZE+1][i] = pair_rows_done[r*WINO_SIZE+1][i] +
            pair_rows_done[r*WINO_SIZE+2][i];
        pair_transformed[r*WINO_SIZE+2][i] = pair_rows_done[r*WINO_SIZE+2][i] -
            pair_rows_done[r*WINO_SIZE+1][i];
        pair_transformed[r*WINO_SIZE+3][i] = pair_rows_done[r*WINO_SIZE+1][i] -
            pair_rows_done[r*WINO_SIZE+3][i];
      end
    end
  end

  // Sign-extend direct-mode pixels
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int i = 0; i < LANES; i++) begin
        data[g][i] = wino ? transformed[g][i] : elem_t'(pixels[g][i]);
      end
    end
  end

  // Register the output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v_valid_r <= 1'b0;
    end else if (i_clear) begin
      v_valid_r <= 1'b0;
    end else begin
      v_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      v_step_r <= i_step;
    end
    if (i_valid && !i_step.idle) begin
      v_data_r <= data;
    end
  end

  // Clear the pair outside sparse steps
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      v_pair_r <= (sparse && !i_step.idle) ? pair_transformed : '0;
    end
  end

  // Sign-extend to array operands
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int i = 0; i < LANES; i++) begin
        o_v_data[g][i] = opnd_t'(signed'(v_data_r[g][i]));
      end
    end
  end

  assign o_v_valid = v_valid_r;
  assign o_v_step  = v_step_r;
  assign o_v_pair  = v_pair_r;

`ifndef SYNTHESIS
  // Check INT8 steps only
  property p_int8_only;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !i_step.fp16 && i_step.mode != MODE_WINO4;
  endproperty
  a_int8_only :
  assert property (p_int8_only);

  // Check forced zeros
  for (genvar g = 0; g < GROUPS; g++) begin : g_forced_checks
    property p_forced_zero;
      @(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_step.mode == MODE_WINO2 && i_step.stride2 &&
          ((i_step.round[1] && g / WINO_SIZE == 3) || (i_step.round[0] && g % WINO_SIZE == 3))
          |-> pixels[g] == '0;
    endproperty
    a_forced_zero :
    assert property (p_forced_zero);
  end
`endif

endmodule
