// MAC position group

module pnp_mac_group
  import pnp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_load,
    input logic i_swap,
    input opnd_t [LANES-1:0] i_data,
    input elem_t [LANES-1:0] i_pair,
    input logic i_wset_write,
    input wset_t i_wset_data,
    input wsel_t i_wset_select,
    input logic i_mul_en,
    input logic i_sum_en,
    input logic i_fp16,
    input logic i_diagonal,
    input logic i_fp_mul_en,
    input logic i_fp_align_en,
    input logic i_fp_sum_en,
    input logic i_fp_round_en,
    input logic [1:0] i_fp_round_phase,
    output psum_t [LANES-1:0] o_psum
);

  localparam int unsigned PROD_W = ELEM_W + WREG_W;
  localparam int unsigned TREE_W = PROD_W + $clog2(LANES);
  localparam int unsigned CHANNELS = LANES / FP_STEP_CYCLES;
  localparam int unsigned PIECES = 4;
  localparam int unsigned SIG_W = 24;
  localparam int unsigned EXP_W = 9;
  localparam int unsigned ZEROS_W = 6;
  localparam int unsigned SELECTS = FP_STEP_CYCLES + 1;
  localparam int unsigned HALF_W = 12;
  localparam int unsigned MAG_W = 48;
  localparam int unsigned GUARD = 3;
  localparam int unsigned ALIGN_W = MAG_W + GUARD + 1;
  localparam int unsigned SUM_W = ALIGN_W + $clog2(LANES) + 1;
  localparam int unsigned NORM_W = SUM_W - 1;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned SCALE_W = 10;

  // A sum is worth magnitude * 2^(exp_max - EXP_OFFSET), where exp_max adds the
  // two operands' biased exponents
  localparam int unsigned EXP_OFFSET = 304;

  wset_t shadow_r;
  wset_t active_r;
  wsel_t shadow_select_r;
  wsel_t active_select_r;
  wsel_t step_select;
  logic [LANES-1:0][LANES-1:0][ELEM_W-1:0] operand;
  logic [LANES-1:0][LANES-1:0][ELEM_W-1:0] operand_r;
  logic [LANES-1:0][8:0] head_r;
  logic [LANES-1:0][SELECTS-1:0] select_r;
  logic diagonal_r;
  logic [SIG_W-1:0] w_sig[LANES][LANES];
  logic [WREG_W-1:0] cell_weight[LANES][LANES];
  logic [PROD_W-1:0] product[LANES][LANES];
  logic signed [TREE_W-1:0] tree_sum[LANES];

  // Decoded FP32 operands
  logic [LANES-1:0] v_sign;
  logic [LANES-1:0] v_zero;
  logic [LANES-1:0] v_inf;
  logic [LANES-1:0] v_nan;
  logic [7:0] v_scale[LANES];
  logic [SIG_W-1:0] v_sig[LANES];
  logic [4:0] v_zeros[LANES];
  opnd_t u_pick[CHANNELS][LANES];
  logic u_sign[CHANNELS][LANES];
  logic u_zero[CHANNELS][LANES];
  logic u_inf[CHANNELS][LANES];
  logic u_nan[CHANNELS][LANES];
  logic [7:0] u_scale[CHANNELS][LANES];
  logic [SIG_W-1:0] u_sig[CHANNELS][LANES];
  logic [4:0] u_zeros[CHANNELS][LANES];

  // Product terms per channel
  logic [CHANNELS-1:0][LANES-1:0] off_diagonal;
  logic [CHANNELS-1:0][LANES-1:0] invalid;
  logic [CHANNELS-1:0][LANES-1:0] term_sign;
  logic [CHANNELS-1:0][LANES-1:0] term_live;
  logic [CHANNELS-1:0][LANES-1:0] term_nan;
  logic [CHANNELS-1:0][LANES-1:0] term_inf;
  logic [CHANNELS-1:0][LANES-1:0][EXP_W-1:0] term_exp;
  logic [CHANNELS-1:0][LANES-1:0][ZEROS_W-1:0] term_zeros;
  logic [CHANNELS-1:0][LANES-1:0][EXP_W-1:0] exp_masked;
  logic not_below[CHANNELS][LANES][LANES];
  logic [CHANNELS-1:0][LANES-1:0] exp_wins;
  logic [CHANNELS-1:0][EXP_W-1:0] exp_max;
  logic [CHANNELS-1:0][LANES-1:0] term_sign_r;
  logic [CHANNELS-1:0][LANES-1:0] term_live_r;
  logic [CHANNELS-1:0][LANES-1:0] term_nan_r;
  logic [CHANNELS-1:0][LANES-1:0] term_inf_r;
  logic [CHANNELS-1:0][LANES-1:0][EXP_W-1:0] term_exp_r;
  logic [CHANNELS-1:0][LANES-1:0][ZEROS_W-1:0] term_zeros_r;
  logic [CHANNELS-1:0][EXP_W-1:0] exp_max_r;
  logic [CHANNELS-1:0][LANES-1:0][PIECES-1:0][PROD_W-1:0] piece;
  logic [CHANNELS-1:0][31:0] dot_result;

  function automatic logic [4:0] trailing_zeros(input logic [SIG_W-1:0] value);
    logic [4:0] count;
    count = 5'd0;
    for (int b = SIG_W - 1; b >= 0; b--) begin
      if (value[b]) count = 5'(b);
    end
    return count;
  endfunction

  // Fill the shadow set
  always_ff @(posedge i_clk) begin
    if (i_wset_write) begin
      shadow_r <= i_wset_data;
      shadow_select_r <= i_wset_select;
    end
  end

  // Swap in the shadow set
  always_ff @(posedge i_clk) begin
    if (i_swap) begin
      active_r <= shadow_r;
      active_select_r <= shadow_select_r;
    end
  end

  // Pick each cell's operand
  // The select picks block 2j or 2j+1 ahead of the operand register, which keeps the
  // multiplexer off the multiplier's path. A swapping step takes the shadow selects, because
  // they become active at the same edge. FP16 pieces 2 and 3 take the input's high half.
  always_comb begin
    for (int o = 0; o < LANES; o++) begin
      for (int i = 0; i < LANES; i++) begin
        step_select[o][i] = ~i_fp16 & (i_swap ? shadow_select_r[o][i] : active_select_r[o][i]);
        if (step_select[o][i]) begin
          operand[o][i] = i_pair[i];
        end else if (i_fp16 && (o / 2) % 2 == 1) begin
          operand[o][i] = {i_data[i][30:23] != 8'd0, i_data[i][22:ELEM_W]};
        end else begin
          operand[o][i] = i_data[i][ELEM_W-1:0];
        end
      end
    end
  end

  // Register the operands
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      operand_r <= operand;
      for (int i = 0; i < LANES; i++) begin
        head_r[i] <= i_data[i][31:23];
      end
    end
  end

  // Register the operand selects
  // Each lane has its own copy, because one register could not reach the weight
  // multiplexers of all 64 cells in time.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      select_r   <= '0;
      diagonal_r <= 1'b0;
    end else if (i_load) begin
      for (int i = 0; i < LANES; i++) begin
        select_r[i] <= i_fp16 ? SELECTS'(2) : SELECTS'(1);
      end
      diagonal_r <= i_diagonal;
    end else begin
      for (int i = 0; i < LANES; i++) begin
        select_r[i] <= {select_r[i][SELECTS-2:1], select_r[i][SELECTS-1], select_r[i][0]};
      end
    end
  end

  // Decode the inputs
  // Cells 0 and 2 of each lane hold the low and high halves of its FP16 significand.
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      v_sig[i]   = {operand_r[2][i], operand_r[0][i]};
      v_sign[i]  = head_r[i][8];
      v_zero[i]  = head_r[i][7:0] == 8'd0 && v_sig[i][22:0] == '0;
      v_inf[i]   = head_r[i][7:0] == 8'hFF && v_sig[i][22:0] == '0;
      v_nan[i]   = head_r[i][7:0] == 8'hFF && v_sig[i][22:0] != '0;
      v_scale[i] = head_r[i][7:0] == 8'd0 ? 8'd1 : head_r[i][7:0];
      v_zeros[i] = trailing_zeros(v_sig[i]);
    end
  end

  // Decode this cycle's weights
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      for (int i = 0; i < LANES; i++) begin
        u_pick[c][i] = '0;
        for (int k = 0; k < FP_STEP_CYCLES; k++) begin
          u_pick[c][i] |= select_r[i][k+1] ? active_r[CHANNELS*k+c][i] : '0;
        end
        u_sign[c][i]  = u_pick[c][i][31];
        u_zero[c][i]  = u_pick[c][i][30:0] == '0;
        u_inf[c][i]   = u_pick[c][i][30:23] == 8'hFF && u_pick[c][i][22:0] == '0;
        u_nan[c][i]   = u_pick[c][i][30:23] == 8'hFF && u_pick[c][i][22:0] != '0;
        u_scale[c][i] = u_pick[c][i][30:23] == 8'd0 ? 8'd1 : u_pick[c][i][30:23];
        u_sig[c][i]   = {u_pick[c][i][30:23] != 8'd0, u_pick[c][i][22:0]};
        u_zeros[c][i] = trailing_zeros(u_sig[c][i]);
      end
    end
  end

  // Route weights to the cells
  // In cycle k of an FP16 step, cell (o, i) multiplies piece o mod 4 of channel 2k + o / 4.
  // Odd pieces take the weight's high half.
  always_comb begin
    for (int o = 0; o < LANES; o++) begin
      for (int i = 0; i < LANES; i++) begin
        w_sig[o][i] = {active_r[o][i][30:23] != 8'd0, active_r[o][i][22:0]};
      end
    end
    for (int o = 0; o < LANES; o++) begin
      for (int i = 0; i < LANES; i++) begin
        cell_weight[o][i] = select_r[i][0] ? active_r[o][i][WREG_W-1:0] : '0;
        for (int k = 0; k < FP_STEP_CYCLES; k++) begin
          if (o % 2 == 1) begin
            cell_weight[o][i] |= select_r[i][k+1] ? w_sig[CHANNELS*k+o/PIECES][i][SIG_W-1:WREG_W] : '0;
          end else begin
            cell_weight[o][i] |= select_r[i][k+1] ? w_sig[CHANNELS*k+o/PIECES][i][WREG_W-1:0] : '0;
          end
        end
      end
    end
  end

  // Multiply weights by inputs
  for (genvar o = 0; o < LANES; o++) begin : g_out
    for (genvar i = 0; i < LANES; i++) begin : g_in
      pnp_mac_cell u_cell (
          .i_clk(i_clk),
          .i_en(i_mul_en | i_fp_mul_en),
          .i_unsigned(~select_r[i][0]),
          .i_weight(cell_weight[o][i]),
          .i_data(operand_r[o][i]),
          .o_product(product[o][i])
      );
    end
  end

  // Sum each output lane
  always_comb begin
    for (int o = 0; o < LANES; o++) begin
      tree_sum[o] = '0;
      for (int i = 0; i < LANES; i++) begin
        tree_sum[o] = tree_sum[o] + TREE_W'($signed(product[o][i]));
      end
    end
  end

  // Classify the FP16 products
  // Depthwise steps force cross-lane products to +0, so a NaN or infinity never crosses channels.
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      for (int i = 0; i < LANES; i++) begin
        off_diagonal[c][i] = diagonal_r && !(select_r[i][i/CHANNELS+1] && i % CHANNELS == c);
        invalid[c][i] = v_nan[i] | u_nan[c][i] | (v_inf[i] & u_zero[c][i])
            | (u_inf[c][i] & v_zero[i]);
        term_nan[c][i] = ~off_diagonal[c][i] & invalid[c][i];
        term_inf[c][i] = ~off_diagonal[c][i] & ~invalid[c][i] & (v_inf[i] | u_inf[c][i]);
        term_live[c][i] = ~off_diagonal[c][i] & ~v_zero[i] & ~u_zero[c][i] & ~v_nan[i]
            & ~v_inf[i] & ~u_nan[c][i] & ~u_inf[c][i];
        term_sign[c][i] = ~off_diagonal[c][i] & (v_sign[i] ^ u_sign[c][i]);
        term_exp[c][i] = EXP_W'(v_scale[i]) + EXP_W'(u_scale[c][i]);
        term_zeros[c][i] = ZEROS_W'(v_zeros[i]) + ZEROS_W'(u_zeros[c][i]);
      end
    end
  end

  // Find the largest live exponent
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      for (int i = 0; i < LANES; i++) begin
        exp_masked[c][i] = term_live[c][i] ? term_exp[c][i] : '0;
      end
      for (int i = 0; i < LANES; i++) begin
        for (int j = 0; j < LANES; j++) begin
          not_below[c][i][j] = exp_masked[c][i] >= exp_masked[c][j];
        end
      end
      for (int i = 0; i < LANES; i++) begin
        exp_wins[c][i] = 1'b1;
        for (int j = 0; j < LANES; j++) begin
          if (j < i) exp_wins[c][i] &= ~not_below[c][j][i];
          else if (j > i) exp_wins[c][i] &= not_below[c][i][j];
        end
      end
      exp_max[c] = '0;
      for (int i = 0; i < LANES; i++) begin
        exp_max[c] |= exp_wins[c][i] ? exp_masked[c][i] : '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fp_mul_en) begin
      term_sign_r <= term_sign;
      term_live_r <= term_live;
      term_nan_r <= term_nan;
      term_inf_r <= term_inf;
      term_exp_r <= term_exp;
      term_zeros_r <= term_zeros;
      exp_max_r <= exp_max;
    end
  end

  // Fused dot products
  for (genvar c = 0; c < CHANNELS; c++) begin : g_dot
    for (genvar i = 0; i < LANES; i++) begin : g_lane
      for (genvar p = 0; p < PIECES; p++) begin : g_piece
        assign piece[c][i][p] = product[PIECES*c+p][i];
      end
    end

    logic [MAG_W-1:0] magnitude[LANES];
    logic [EXP_W:0] distance[LANES];
    logic [SHIFT_W-1:0] shift[LANES];
    logic [MAG_W+GUARD-1:0] aligned[LANES];
    logic sticky[LANES];
    logic [ALIGN_W-1:0] jammed_r[LANES];
    logic [LANES-1:0] negate_r;
    logic [EXP_W-1:0] aligned_exp_r;
    logic nan_r;
    logic inf_r;
    logic inf_negative_r;
    logic zero_negative_r;

    logic [SUM_W-1:0] term[LANES];
    logic [3:0] negatives;
    logic [SUM_W-1:0] sum;
    logic [SUM_W-1:0] sum_negated;
    logic [NORM_W-1:0] sum_r;
    logic [NORM_W-1:0] sum_negated_r;
    logic sum_negative_r;
    logic signed [SCALE_W-1:0] scale_r;
    logic sum_nan_r;
    logic sum_inf_r;
    logic sum_inf_negative_r;
    logic sum_zero_negative_r;

    logic [NORM_W-1:0] sum_mag;
    logic [31:0] rounded;

    // Recombine and align the products
    // Align here rather than in the sum stage, which has no time left. The shift comes early
    // from the exponents, and the sticky bit from the operands' trailing zeros.
    always_comb begin
      for (int i = 0; i < LANES; i++) begin
        magnitude[i] = MAG_W'(piece[c][i][0]) + (MAG_W'(piece[c][i][1]) << HALF_W)
            + (MAG_W'(piece[c][i][2]) << HALF_W) + (MAG_W'(piece[c][i][3]) << (2 * HALF_W));
        distance[i] = {1'b0, exp_max_r[c]} - {1'b0, term_exp_r[c][i]};
        shift[i] = distance[i] >= (EXP_W + 1)'(2 ** SHIFT_W - 1) ? '1 : distance[i][SHIFT_W-1:0];
        aligned[i] = {magnitude[i], GUARD'(0)} >> shift[i];
        sticky[i] = distance[i] > (EXP_W + 1)'(term_zeros_r[c][i]) + (EXP_W + 1)'(GUARD);
      end
    end

    // Jam sticky bits below products
    // Keep a negative product inverted, so the sum stage adds its two's complement with no select.
    always_ff @(posedge i_clk) begin
      if (i_fp_align_en) begin
        for (int i = 0; i < LANES; i++) begin
          if (!term_live_r[c][i]) begin
            jammed_r[i] <= '0;
          end else if (term_sign_r[c][i]) begin
            jammed_r[i] <= ~{aligned[i], sticky[i]};
          end else begin
            jammed_r[i] <= {aligned[i], sticky[i]};
          end
          negate_r[i] <= term_live_r[c][i] & term_sign_r[c][i];
        end
        aligned_exp_r <= exp_max_r[c];
        nan_r <= |term_nan_r[c] || (|(term_inf_r[c] & ~term_sign_r[c]) && |(term_inf_r[c] & term_sign_r[c]));
        inf_r <= |term_inf_r[c];
        inf_negative_r <= |(term_inf_r[c] & term_sign_r[c]);
        zero_negative_r <= &term_sign_r[c] && !(|term_live_r[c]);
      end
    end

    // Add the signed products
    // Build the negated sum in parallel, so the magnitude needs no carry chain after the sign.
    always_comb begin
      negatives = '0;
      for (int i = 0; i < LANES; i++) begin
        term[i]   = {{(SUM_W - ALIGN_W) {negate_r[i]}}, jammed_r[i]};
        negatives = negatives + 4'(negate_r[i]);
      end
      sum = SUM_W'(negatives);
      sum_negated = SUM_W'(4'(LANES) - negatives);
      for (int i = 0; i < LANES; i++) begin
        sum = sum + term[i];
        sum_negated = sum_negated + ~term[i];
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_fp_sum_en) begin
        sum_negative_r <= sum[SUM_W-1];
        sum_r <= sum[NORM_W-1:0];
        sum_negated_r <= sum_negated[NORM_W-1:0];
        scale_r <= $signed(SCALE_W'(aligned_exp_r)) - $signed(SCALE_W'(EXP_OFFSET));
        sum_nan_r <= nan_r;
        sum_inf_r <= inf_r;
        sum_inf_negative_r <= inf_negative_r;
        sum_zero_negative_r <= zero_negative_r;
      end
    end

    // Round once
    // A zero sum takes the sign of its zero products, which is set only when none is live.
    assign sum_mag = sum_negative_r ? sum_negated_r : sum_r;

    pnp_fp_norm #(
        .W (NORM_W),
        .EW(SCALE_W)
    ) u_norm (
        .i_sign(sum_negative_r | sum_zero_negative_r),
        .i_mag (sum_mag),
        .i_exp (scale_r),
        .o_fp32(rounded)
    );

    // Apply the special values
    always_comb begin
      if (sum_nan_r) begin
        dot_result[c] = 32'h7FC0_0000;
      end else if (sum_inf_r) begin
        dot_result[c] = {sum_inf_negative_r, 8'hFF, 23'd0};
      end else begin
        dot_result[c] = rounded;
      end
    end
  end

  // Write the partial sums
  always_ff @(posedge i_clk) begin
    if (i_sum_en) begin
      for (int o = 0; o < LANES; o++) begin
        o_psum[o] <= PSUM_W'(tree_sum[o]);
      end
    end else if (i_fp_round_en) begin
      for (int c = 0; c < CHANNELS; c++) begin
        o_psum[{i_fp_round_phase, 1'(c)}] <= dot_result[c];
      end
    end
  end

`ifndef SYNTHESIS
  // Check the swap
  property p_swap_takes_shadow;
    @(posedge i_clk) disable iff (!i_rst_n) i_swap |=> active_r == $past(
        shadow_r
    );
  endproperty
  a_swap_takes_shadow :
  assert property (p_swap_takes_shadow);

  property p_active_holds;
    @(posedge i_clk) disable iff (!i_rst_n) !i_swap |=> $stable(
        active_r
    );
  endproperty
  a_active_holds :
  assert property (p_active_holds);

  property p_swap_takes_selects;
    @(posedge i_clk) disable iff (!i_rst_n) i_swap |=> active_select_r == $past(
        shadow_select_r
    );
  endproperty
  a_swap_takes_selects :
  assert property (p_swap_takes_selects);

  property p_selects_hold;
    @(posedge i_clk) disable iff (!i_rst_n) !i_swap |=> $stable(
        active_select_r
    );
  endproperty
  a_selects_hold :
  assert property (p_selects_hold);

  // Check formats never mix
  property p_one_format_in_cells;
    @(posedge i_clk) disable iff (!i_rst_n) !(i_mul_en && i_fp_mul_en);
  endproperty
  a_one_format_in_cells :
  assert property (p_one_format_in_cells);

  property p_one_writer;
    @(posedge i_clk) disable iff (!i_rst_n) !(i_sum_en && i_fp_round_en);
  endproperty
  a_one_writer :
  assert property (p_one_writer);
`endif

endmodule
