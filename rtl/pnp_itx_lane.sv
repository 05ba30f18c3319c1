// Input transform FP16 lane

module pnp_itx_lane
  import pnp_pkg::*;
  import pnp_itx_pkg::*;
(
    input logic i_clk,
    input logic [WIN_BEATS-1:0][ITX_PORTS-1:0][15:0] i_pixels,
    input logic i_wino2,
    input logic i_wino4,
    input logic [1:0] i_round,
    output logic [GROUPS-1:0][31:0] o_value
);

  localparam int unsigned N4 = 6;
  localparam int unsigned N2 = 4;
  localparam int unsigned SEL_ROWS = 4;
  localparam int unsigned MAG_W = FIX_V_W - 1;
  localparam int unsigned LZ_W = $clog2(MAG_W + 1);
  localparam int unsigned SIG_W = 24;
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

  // F(4x4) rows of B^T d held for each round
  localparam int ROUND_ROWS[3][SEL_ROWS] = '{'{0, 1, 2, 3}, '{2, 3, 4, 5}, '{5, 5, 5, 5}};

  // Window slot of F(4x4) row k, column c: rows in beat pairs {0, 2}, {1, 3}, {4, 5}
  function automatic int unsigned beat_of(input int unsigned k);
    return (k >= 4) ? 2 : k % 2;
  endfunction

  function automatic int unsigned port_of(input int unsigned k, input int unsigned c);
    return ((k >= 4) ? k - 4 : k / 2) * 8 + c;
  endfunction

  // Terms of a value times a nonzero weight
  function automatic terms_t terms_weighted(input terms_t a, input int weight);
    return (weight > 0) ? a : terms_neg(a);
  endfunction

  // Sum six values by one row of B^T, with their special terms. Zero weights leave
  // their value out, so a NaN there does not spread.
  function automatic fix_v_t row_sum(input fix_v_t [N4-1:0] values, input terms_t [N4-1:0] terms,
                                     input int weights[N4], output terms_t sum_terms);
    fix_v_t sum;
    sum = '0;
    sum_terms = TERMS_NONE;
    for (int k = 0; k < N4; k++) begin
      if (weights[k] != 0) begin
        sum = sum + fix_v_t'(weights[k]) * values[k];
        sum_terms = terms_add(sum_terms, terms_weighted(terms[k], weights[k]));
      end
    end
    return sum;
  endfunction

  // Decode stage
  fix_x_t [WIN_BEATS-1:0][ITX_PORTS-1:0] x_r;
  terms_t [WIN_BEATS-1:0][ITX_PORTS-1:0] xt_r;
  logic s1_wino2_r;
  logic s1_wino4_r;
  logic [1:0] s1_round_r;

  // Column stage
  fix_v_t [N4-1:0][N4-1:0] col4_in;
  terms_t [N4-1:0][N4-1:0] col4_in_terms;
  fix_v_t [N2-1:0][N4-1:0] col2_in;
  terms_t [N2-1:0][N4-1:0] col2_in_terms;
  fix_t_t [N4-1:0][N4-1:0] col4;
  terms_t [N4-1:0][N4-1:0] col4_terms;
  fix_t_t [N2-1:0][N2-1:0] col2;
  terms_t [N2-1:0][N2-1:0] col2_terms;
  fix_t_t [SEL_ROWS-1:0][N4-1:0] t_nxt;
  terms_t [SEL_ROWS-1:0][N4-1:0] tt_nxt;
  fix_t_t [SEL_ROWS-1:0][N4-1:0] t_r;
  terms_t [SEL_ROWS-1:0][N4-1:0] tt_r;
  logic s2_wino2_r;
  logic s2_wino4_r;
  logic [1:0] s2_round_r;

  // Row stage
  fix_v_t [SEL_ROWS-1:0][N4-1:0] row_in;
  fix_v_t [SEL_ROWS-1:0][N4-1:0] row4;
  terms_t [SEL_ROWS-1:0][N4-1:0] row4_terms;
  fix_v_t [SEL_ROWS-1:0][N2-1:0] row2;
  terms_t [SEL_ROWS-1:0][N2-1:0] row2_terms;
  fix_v_t [GROUPS-1:0] v_nxt;
  terms_t [GROUPS-1:0] vt_nxt;
  fix_v_t [GROUPS-1:0] v_r;
  terms_t [GROUPS-1:0] vt_r;

  // Magnitude stage
  logic [GROUPS-1:0][MAG_W-1:0] mag_nxt;
  logic [GROUPS-1:0][LZ_W-1:0] lz_nxt;
  logic [GROUPS-1:0][MAG_W-1:0] mag_r;
  logic [GROUPS-1:0][LZ_W-1:0] lz_r;
  logic [GROUPS-1:0] sign_r;
  terms_t [GROUPS-1:0] mt_r;

  // Decode every word to its exact value and special terms
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < WIN_BEATS; b++) begin
      for (int j = 0; j < ITX_PORTS; j++) begin
        x_r[b][j]  <= fix_of(i_pixels[b][j]);
        xt_r[b][j] <= terms_of(i_pixels[b][j]);
      end
    end
    s1_wino2_r <= i_wino2;
    s1_wino4_r <= i_wino4;
    s1_round_r <= i_round;
  end

  // Gather each column of the window, F(2x2) columns padded with zeros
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

  // Sum the columns of B^T d in both tile sizes. The sums fit the column width, so
  // the upper bits of the wider sum are dropped.
  always_comb begin
    for (int i = 0; i < N4; i++) begin
      for (int c = 0; c < N4; c++) begin
        col4[i][c] = fix_t_t'(row_sum(col4_in[c], col4_in_terms[c], BT4[i], col4_terms[i][c]));
      end
    end
    for (int i = 0; i < N2; i++) begin
      for (int c = 0; c < N2; c++) begin
        col2[i][c] = fix_t_t'(row_sum(col2_in[c], col2_in_terms[c], BT2[i], col2_terms[i][c]));
      end
    end
  end

  // Keep the rows that the round uses, or pass the words through in direct modes
  always_comb begin
    for (int s = 0; s < SEL_ROWS; s++) begin
      for (int c = 0; c < N4; c++) begin
        if (s1_wino4_r) begin
          t_nxt[s][c]  = col4[ROUND_ROWS[0][s]][c];
          tt_nxt[s][c] = col4_terms[ROUND_ROWS[0][s]][c];
          if (s1_round_r == 2'd1) begin
            t_nxt[s][c]  = col4[ROUND_ROWS[1][s]][c];
            tt_nxt[s][c] = col4_terms[ROUND_ROWS[1][s]][c];
          end else if (s1_round_r == 2'd2) begin
            t_nxt[s][c]  = col4[ROUND_ROWS[2][s]][c];
            tt_nxt[s][c] = col4_terms[ROUND_ROWS[2][s]][c];
          end
        end else if (c >= N2) begin
          t_nxt[s][c]  = '0;
          tt_nxt[s][c] = TERMS_NONE;
        end else if (s1_wino2_r) begin
          t_nxt[s][c]  = col2[s][c];
          tt_nxt[s][c] = col2_terms[s][c];
        end else begin
          t_nxt[s][c]  = fix_t_t'(x_r[0][s*N2+c]);
          tt_nxt[s][c] = xt_r[0][s*N2+c];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    t_r <= t_nxt;
    tt_r <= tt_nxt;
    s2_wino2_r <= s1_wino2_r;
    s2_wino4_r <= s1_wino4_r;
    s2_round_r <= s1_round_r;
  end

  // Sum the rows of (B^T d) B
  always_comb begin
    for (int s = 0; s < SEL_ROWS; s++) begin
      for (int l = 0; l < N4; l++) begin
        row_in[s][l] = fix_v_t'(t_r[s][l]);
      end
      for (int j = 0; j < N4; j++) begin
        row4[s][j] = row_sum(row_in[s], tt_r[s], BT4[j], row4_terms[s][j]);
      end
      for (int j = 0; j < N2; j++) begin
        row2[s][j] = row_sum(row_in[s], tt_r[s], BT2[j], row2_terms[s][j]);
      end
    end
  end

  // Place each position of the round in its group. Groups past position 35 in round 2
  // carry +0.
  always_comb begin
    for (int p = 0; p < GROUPS; p++) begin
      if (s2_wino4_r) begin
        v_nxt[p]  = '0;
        vt_nxt[p] = '{nan: 1'b0, pinf: 1'b0, ninf: 1'b0, zneg: 1'b0, zpos: 1'b1};
        for (int round = 0; round < 3; round++) begin
          if (s2_round_r == 2'(round) && p + GROUPS * round < N4 * N4) begin
            v_nxt[p]  = row4[(p+GROUPS*round)/N4-ROUND_ROWS[round][0]][(p+GROUPS*round)%N4];
            vt_nxt[p] = row4_terms[(p+GROUPS*round)/N4-ROUND_ROWS[round][0]][(p+GROUPS*round)%N4];
          end
        end
      end else if (s2_wino2_r) begin
        v_nxt[p]  = row2[p/N2][p%N2];
        vt_nxt[p] = row2_terms[p/N2][p%N2];
      end else begin
        v_nxt[p]  = fix_v_t'(t_r[p/N2][p%N2]);
        vt_nxt[p] = tt_r[p/N2][p%N2];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    v_r  <= v_nxt;
    vt_r <= vt_nxt;
  end

  // Take the magnitude and count its leading zeros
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
      sign_r[p] <= v_r[p][FIX_V_W-1];
    end
    mt_r <= vt_r;
  end

  // Rounds here because pnp_fp_norm would move the zero count of the stage before into this one
  // Normalize and round once to FP32. Every value is a multiple of 2^-24 below 2^23,
  // so no result is subnormal or overflows.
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
