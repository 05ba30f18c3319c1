// Input transform FP16 lane

module pnp_itx_lane
  import pnp_pkg::*;
  import pnp_itx_pkg::*;
(
    input logic i_clk,
    input logic [WIN_BEATS-1:0][ITX_PORTS-1:0][15:0] i_pixels,
    input logic i_wino2,
    input logic i_wino4,
    input logic i_stride2,
    input logic [1:0] i_round,
    output logic [GROUPS-1:0][31:0] o_value
);

  localparam int unsigned N4 = 6;
  localparam int unsigned N2 = 4;
  localparam int unsigned SEL_ROWS = 4;
  localparam int unsigned MAG_W = FIX_V_W - 1;
  localparam int unsigned LZ_W = $clog2(MAG_W + 1);
  localparam int unsigned SIG_W = 24;
  localparam int unsigned COL_LOW_W = 23;
  localparam int unsigned ROW_LOW_W = 24;
  localparam int unsigned ADDENDS = 5;
  localparam logic [31:0] FP32_QNAN = 32'h7fc0_0000;
  localparam logic [31:0] FP32_PINF = 32'h7f80_0000;
  localparam logic [31:0] FP32_NINF = 32'hff80_0000;

  localparam int BT4[N4][N4] = '{
      '{4, 0, -5, 0, 1, 0},
      '{0, -4, -4, 1, 1, 0},
      '{0, 4, -4, -1, 1, 0},
      '{0, -2, -1, 2, 1, 0},
      '{0, 2, -1, -2, 1, 0},
      '{0, 4, 0, -5, 0, 1}
  };
  // F(2x2) rows padded to six columns, so that one sum serves both tile sizes
  localparam int BT2[N2][N4] = '{
      '{1, 0, -1, 0, 0, 0},
      '{0, 1, 1, 0, 0, 0},
      '{0, -1, 1, 0, 0, 0},
      '{0, 1, 0, -1, 0, 0}
  };

  // Rows kept per F(4x4) round
  localparam int ROUND_ROWS[3][SEL_ROWS] = '{'{0, 1, 2, 3}, '{2, 3, 4, 5}, '{5, 5, 5, 5}};

  // Window place of F(4x4) rows
  // F(4x4) rows come in beat pairs {0, 2}, {1, 3} and {4, 5}.
  function automatic int unsigned beat_of(input int unsigned k);
    return (k >= 4) ? 2 : k % 2;
  endfunction

  function automatic int unsigned port_of(input int unsigned k, input int unsigned c);
    return ((k >= 4) ? k - 4 : k / 2) * 8 + c;
  endfunction

  // Negate terms of negative weights
  function automatic terms_t terms_weighted(input terms_t a, input int weight);
    return (weight > 0) ? a : terms_neg(a);
  endfunction

  // Reduce six values weighted by one row of B^T to a sum and a carry word, with
  // their special terms. Zero weights leave their value out, so a NaN there does not
  // spread. A weight of -5 takes two addends, no row has more than four, and the
  // last addend carries the ones of the negated addends.
  function automatic void weighted_csa(input fix_v_t [N4-1:0] values, input terms_t [N4-1:0] terms,
                                       input int weights[N4], output fix_v_t sum,
                                       output fix_v_t carry, output terms_t sum_terms);
    fix_v_t addends[ADDENDS];
    fix_v_t correction;
    fix_v_t next_sum;
    int count;
    for (int n = 0; n < ADDENDS; n++) begin
      addends[n] = '0;
    end
    correction = '0;
    count = 0;
    sum_terms = TERMS_NONE;
    for (int k = 0; k < N4; k++) begin
      if (weights[k] != 0) begin
        sum_terms = terms_add(sum_terms, terms_weighted(terms[k], weights[k]));
      end
      case (weights[k])
        1: begin
          addends[count] = values[k];
          count++;
        end
        2: begin
          addends[count] = values[k] << 1;
          count++;
        end
        4: begin
          addends[count] = values[k] << 2;
          count++;
        end
        -1: begin
          addends[count] = ~values[k];
          correction = correction + fix_v_t'(1);
          count++;
        end
        -2: begin
          addends[count] = ~(values[k] << 1);
          correction = correction + fix_v_t'(1);
          count++;
        end
        -4: begin
          addends[count] = ~(values[k] << 2);
          correction = correction + fix_v_t'(1);
          count++;
        end
        -5: begin
          addends[count] = ~(values[k] << 2);
          addends[count+1] = ~values[k];
          correction = correction + fix_v_t'(2);
          count += 2;
        end
        default: ;
      endcase
    end
    addends[ADDENDS-1] = correction;

    // Add in carry-save form
    sum = '0;
    carry = '0;
    for (int n = 0; n < ADDENDS; n++) begin
      next_sum = sum ^ carry ^ addends[n];
      carry = ((sum & carry) | (sum & addends[n]) | (carry & addends[n])) << 1;
      sum = next_sum;
    end
  endfunction

  // Decode stage
  fix_x_t [WIN_BEATS-1:0][ITX_PORTS-1:0] x_r;
  terms_t [WIN_BEATS-1:0][ITX_PORTS-1:0] xt_r;
  logic s1_wino2_r;
  logic s1_wino4_r;
  logic s1_phase_r;
  logic [1:0] s1_round_r;

  // Column stage
  fix_v_t [N4-1:0][N4-1:0] col4_in;
  terms_t [N4-1:0][N4-1:0] col4_in_terms;
  fix_v_t [N2-1:0][N4-1:0] col2_in;
  terms_t [N2-1:0][N4-1:0] col2_in_terms;
  fix_v_t [N4-1:0][N4-1:0] col4_sum;
  fix_v_t [N4-1:0][N4-1:0] col4_carry;
  terms_t [N4-1:0][N4-1:0] col4_terms;
  fix_v_t [N2-1:0][N2-1:0] col2_sum;
  fix_v_t [N2-1:0][N2-1:0] col2_carry;
  terms_t [N2-1:0][N2-1:0] col2_terms;
  fix_t_t [SEL_ROWS-1:0][N4-1:0] pick_sum;
  fix_t_t [SEL_ROWS-1:0][N4-1:0] pick_carry;
  fix_t_t [SEL_ROWS-1:0][N4-1:0] t_nxt;
  terms_t [SEL_ROWS-1:0][N4-1:0] tt_nxt;
  fix_t_t [SEL_ROWS-1:0][N4-1:0] t_r;
  terms_t [SEL_ROWS-1:0][N4-1:0] tt_r;
  logic s2_wino2_r;
  logic s2_wino4_r;
  logic s2_phase_r;
  logic [1:0] s2_round_r;

  // Row stage
  fix_v_t [SEL_ROWS-1:0][N4-1:0] row_in;
  fix_v_t [SEL_ROWS-1:0][N4-1:0] row4_sum;
  fix_v_t [SEL_ROWS-1:0][N4-1:0] row4_carry;
  terms_t [SEL_ROWS-1:0][N4-1:0] row4_terms;
  fix_v_t [SEL_ROWS-1:0][N2-1:0] row2_sum;
  fix_v_t [SEL_ROWS-1:0][N2-1:0] row2_carry;
  terms_t [SEL_ROWS-1:0][N2-1:0] row2_terms;
  fix_v_t [GROUPS-1:0] place_sum;
  fix_v_t [GROUPS-1:0] place_carry;
  fix_v_t [GROUPS-1:0] v_nxt;
  terms_t [GROUPS-1:0] vt_nxt;
  fix_v_t [GROUPS-1:0] v_r;
  terms_t [GROUPS-1:0] vt_r;
  logic s3_phase_r;
  logic [GROUPS-1:0] negate;

  // Magnitude stage
  logic [GROUPS-1:0][MAG_W-1:0] mag_nxt;
  logic [GROUPS-1:0][LZ_W-1:0] lz_nxt;
  logic [GROUPS-1:0][MAG_W-1:0] mag_r;
  logic [GROUPS-1:0][LZ_W-1:0] lz_r;
  logic [GROUPS-1:0] sign_r;
  terms_t [GROUPS-1:0] mt_r;

  // Decode the words
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < WIN_BEATS; b++) begin
      for (int j = 0; j < ITX_PORTS; j++) begin
        x_r[b][j]  <= fix_of(i_pixels[b][j]);
        xt_r[b][j] <= terms_of(i_pixels[b][j]);
      end
    end
    s1_wino2_r <= i_wino2;
    s1_wino4_r <= i_wino4;
    s1_phase_r <= i_wino2 & i_stride2;
    s1_round_r <= i_round;
  end

  // Gather window columns
  always_comb begin
    for (int c = 0; c < N4; c++) begin
      for (int k = 0; k < N4; k++) begin
        col4_in[c][k] = fix_v_t'(x_r[beat_of(k)][port_of(k, c)]);
        col4_in_terms[c][k] = xt_r[beat_of(k)][port_of(k, c)];
      end
    end
    for (int c = 0; c < N2; c++) begin
      for (int k = 0; k < N4; k++) begin
        col2_in[c][k] = (k < N2) ? fix_v_t'(x_r[0][k*N2+c]) : '0;
        col2_in_terms[c][k] = (k < N2) ? xt_r[0][k*N2+c] : TERMS_NONE;
      end
    end
  end

  // Column pass in carry-save form
  // The sums fit the column width, so the upper bits are dropped.
  always_comb begin
    for (int i = 0; i < N4; i++) begin
      for (int c = 0; c < N4; c++) begin
        weighted_csa(col4_in[c], col4_in_terms[c], BT4[i], col4_sum[i][c], col4_carry[i][c],
                     col4_terms[i][c]);
      end
    end
    for (int i = 0; i < N2; i++) begin
      for (int c = 0; c < N2; c++) begin
        weighted_csa(col2_in[c], col2_in_terms[c], BT2[i], col2_sum[i][c], col2_carry[i][c],
                     col2_terms[i][c]);
      end
    end
  end

  // Select the round's rows
  always_comb begin
    for (int s = 0; s < SEL_ROWS; s++) begin
      for (int c = 0; c < N4; c++) begin
        if (s1_wino4_r) begin
          pick_sum[s][c] = fix_t_t'(col4_sum[ROUND_ROWS[0][s]][c]);
          pick_carry[s][c] = fix_t_t'(col4_carry[ROUND_ROWS[0][s]][c]);
          tt_nxt[s][c] = col4_terms[ROUND_ROWS[0][s]][c];
          if (s1_round_r == 2'd1) begin
            pick_sum[s][c] = fix_t_t'(col4_sum[ROUND_ROWS[1][s]][c]);
            pick_carry[s][c] = fix_t_t'(col4_carry[ROUND_ROWS[1][s]][c]);
            tt_nxt[s][c] = col4_terms[ROUND_ROWS[1][s]][c];
          end else if (s1_round_r == 2'd2) begin
            pick_sum[s][c] = fix_t_t'(col4_sum[ROUND_ROWS[2][s]][c]);
            pick_carry[s][c] = fix_t_t'(col4_carry[ROUND_ROWS[2][s]][c]);
            tt_nxt[s][c] = col4_terms[ROUND_ROWS[2][s]][c];
          end
        end else if (c >= N2) begin
          pick_sum[s][c] = '0;
          pick_carry[s][c] = '0;
          tt_nxt[s][c] = TERMS_NONE;
        end else if (s1_wino2_r) begin
          pick_sum[s][c] = fix_t_t'(col2_sum[s][c]);
          pick_carry[s][c] = fix_t_t'(col2_carry[s][c]);
          tt_nxt[s][c] = col2_terms[s][c];
        end else begin
          pick_sum[s][c] = fix_t_t'(x_r[0][s*N2+c]);
          pick_carry[s][c] = '0;
          tt_nxt[s][c] = xt_r[0][s*N2+c];
        end
      end
    end
  end

  // Resolve each column by carry select
  for (genvar s = 0; s < SEL_ROWS; s++) begin : g_col_row
    for (genvar c = 0; c < N4; c++) begin : g_col
      pnp_csel_add #(
          .WIDTH(FIX_T_W),
          .LOW_W(COL_LOW_W)
      ) u_col_add (
          .i_clk(i_clk),
          .i_a  (pick_sum[s][c]),
          .i_b  (pick_carry[s][c]),
          .o_sum(t_nxt[s][c])
      );
    end
  end

  always_ff @(posedge i_clk) begin
    t_r <= t_nxt;
    tt_r <= tt_nxt;
    s2_wino2_r <= s1_wino2_r;
    s2_wino4_r <= s1_wino4_r;
    s2_phase_r <= s1_phase_r;
    s2_round_r <= s1_round_r;
  end

  // Row pass in carry-save form
  always_comb begin
    for (int s = 0; s < SEL_ROWS; s++) begin
      for (int l = 0; l < N4; l++) begin
        row_in[s][l] = fix_v_t'(t_r[s][l]);
      end
      for (int j = 0; j < N4; j++) begin
        weighted_csa(row_in[s], tt_r[s], BT4[j], row4_sum[s][j], row4_carry[s][j],
                     row4_terms[s][j]);
      end
      for (int j = 0; j < N2; j++) begin
        weighted_csa(row_in[s], tt_r[s], BT2[j], row2_sum[s][j], row2_carry[s][j],
                     row2_terms[s][j]);
      end
    end
  end

  // Place positions in groups
  // Groups past position 35 in round 2 carry +0.
  always_comb begin
    for (int p = 0; p < GROUPS; p++) begin
      if (s2_wino4_r) begin
        place_sum[p] = '0;
        place_carry[p] = '0;
        vt_nxt[p] = '{nan: 1'b0, pinf: 1'b0, ninf: 1'b0, zneg: 1'b0, zpos: 1'b1};
        for (int round = 0; round < 3; round++) begin
          if (s2_round_r == 2'(round) && p + GROUPS * round < N4 * N4) begin
            place_sum[p] = row4_sum[(p+GROUPS*round)/N4-ROUND_ROWS[round][0]][(p+GROUPS*round)%N4];
            place_carry[p] =
                row4_carry[(p+GROUPS*round)/N4-ROUND_ROWS[round][0]][(p+GROUPS*round)%N4];
            vt_nxt[p] = row4_terms[(p+GROUPS*round)/N4-ROUND_ROWS[round][0]][(p+GROUPS*round)%N4];
          end
        end
      end else if (s2_wino2_r) begin
        place_sum[p] = row2_sum[p/N2][p%N2];
        place_carry[p] = row2_carry[p/N2][p%N2];
        vt_nxt[p] = row2_terms[p/N2][p%N2];
      end else begin
        place_sum[p] = fix_v_t'(t_r[p/N2][p%N2]);
        place_carry[p] = '0;
        vt_nxt[p] = tt_r[p/N2][p%N2];
      end
    end
  end

  // Resolve each group by carry select
  for (genvar p = 0; p < GROUPS; p++) begin : g_group
    pnp_csel_add #(
        .WIDTH(FIX_V_W),
        .LOW_W(ROW_LOW_W)
    ) u_row_add (
        .i_clk(i_clk),
        .i_a  (place_sum[p]),
        .i_b  (place_carry[p]),
        .o_sum(v_nxt[p])
    );
  end

  always_ff @(posedge i_clk) begin
    v_r <= v_nxt;
    vt_r <= vt_nxt;
    s3_phase_r <= s2_phase_r;
  end

  // Negate a phase tile's positions where exactly one of i, j is 3, because B'^T is B^T
  // with its last row negated. Rounding is symmetric and the special terms are negated
  // with the value, which leaves the column and row stages as they are.
  always_comb begin
    for (int p = 0; p < GROUPS; p++) begin
      negate[p] = s3_phase_r & ((p / N2 == N2 - 1) != (p % N2 == N2 - 1));
    end
  end

  // Magnitude and leading zeros
  always_comb begin
    for (int p = 0; p < GROUPS; p++) begin
      mag_nxt[p] = v_r[p][FIX_V_W-1] ? MAG_W'(-v_r[p]) : MAG_W'(v_r[p]);
      lz_nxt[p]  = LZ_W'(MAG_W);
      for (int b = 0; b < MAG_W; b++) begin
        if (mag_nxt[p][b]) begin
          lz_nxt[p] = LZ_W'(MAG_W - 1 - b);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    mag_r <= mag_nxt;
    lz_r  <= lz_nxt;
    for (int p = 0; p < GROUPS; p++) begin
      sign_r[p] <= v_r[p][FIX_V_W-1] ^ negate[p];
      mt_r[p]   <= negate[p] ? terms_neg(vt_r[p]) : vt_r[p];
    end
  end

  // Normalize and round once to FP32
  // Round here rather than in pnp_fp_norm, which would pull the zero count of the stage
  // before into this one. Every value is a multiple of 2^-24 below 2^23, so no result is
  // subnormal or overflows.
  always_comb begin
    for (int p = 0; p < GROUPS; p++) begin
      logic [MAG_W-1:0] norm;
      logic [SIG_W-1:0] significand;
      logic round_bit;
      logic sticky;
      logic increment;
      logic [SIG_W:0] rounded;
      logic [7:0] exponent;
      norm = mag_r[p] << lz_r[p];
      significand = norm[MAG_W-1-:SIG_W];
      round_bit = norm[MAG_W-1-SIG_W];
      sticky = |norm[MAG_W-2-SIG_W:0];
      increment = round_bit & (sticky | significand[0]);
      rounded = {1'b0, significand} + (SIG_W + 1)'(increment);
      exponent = 8'(MAG_W + 102) - 8'(lz_r[p]) + 8'(rounded[SIG_W]);
      if (mt_r[p].nan || (mt_r[p].pinf && mt_r[p].ninf)) begin
        o_value[p] = FP32_QNAN;
      end else if (mt_r[p].pinf) begin
        o_value[p] = FP32_PINF;
      end else if (mt_r[p].ninf) begin
        o_value[p] = FP32_NINF;
      end else if (lz_r[p] == LZ_W'(MAG_W)) begin
        o_value[p] = {mt_r[p].zneg, 31'd0};
      end else begin
        o_value[p] = {sign_r[p], exponent, rounded[SIG_W] ? 23'd0 : rounded[SIG_W-2:0]};
      end
    end
  end

endmodule
