// Column strip geometry

module pnp_seq_strip
  import pnp_pkg::*;
  import pnp_seq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    // Only the layer's shape fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input layer_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_first,
    input logic i_next,
    input logic i_step,
    output logic o_done,
    output tile_t o_tc0,
    output tile_t o_ntc,
    output cnt_t o_rows,
    output logic o_last,
    output tile_t o_next_tc0,
    output tile_t o_next_ntc,
    output logic signed [DIM_W:0] o_in_x0,
    output logic [DIM_W-1:0] o_in_cols,
    output logic signed [DIM_W:0] o_next_in_x0,
    output logic [DIM_W-1:0] o_next_in_cols,
    output tile_t o_store_col0,
    output tile_t o_store_cols
);

  localparam int unsigned SEG_WINO4 = 16;

  tile_t tc0_r;
  tile_t ntc_r;
  cnt_t rows_r;
  logic [7:0] sum_r;
  logic [1:0] phase_r;
  logic first_r;
  logic last_r;
  tile_t next_tc0_r;
  tile_t next_ntc_r;
  logic signed [DIM_W:0] in_x0_r;
  logic signed [DIM_W:0] next_in_x0_r;
  logic [DIM_W-1:0] in_cols_r;
  logic [DIM_W-1:0] next_in_cols_r;
  tile_t store_col0_r;
  tile_t store_cols_r;

  logic [2:0] tw_log;
  logic [DIM_W-1:0] k_size;
  tile_t store_w;
  tile_t store_cols_full;
  tile_t next_store_col0;
  cnt_t batch_max;
  logic [7:0] row_step;
  logic rows_done;

  assign tw_log = tile_w_log(i_cfg.mode);
  assign k_size = (i_cfg.mode inside {MODE_CONV1, MODE_MATMUL}) ? DIM_W'(1) : DIM_W'(3);

  // Output columns of the strip's stores
  assign store_w = i_cfg.pooled ? i_cfg.out_w >> 1 : i_cfg.out_w;
  assign store_cols_full = i_cfg.pooled ? tile_px(
      i_cfg.wino_s2, tw_log, ntc_r
  ) >> 1 : tile_px(
      i_cfg.wino_s2, tw_log, ntc_r
  );
  assign next_store_col0 = i_cfg.pooled ? tile_px(
      i_cfg.wino_s2, tw_log, next_tc0_r
  ) >> 1 : tile_px(
      i_cfg.wino_s2, tw_log, next_tc0_r
  );

  // Input columns of a strip carry the halo of its outer tiles
  function automatic logic signed [DIM_W:0] in_x0_of(input logic [2:0] tw, input logic wino_s2,
                                                     input logic stride2, input logic pad,
                                                     input tile_t tc0);
    return ((DIM_W + 1)'(tile_px(wino_s2, tw, tc0)) << stride2) - (pad ? 1 : 0);
  endfunction

  function automatic logic [DIM_W-1:0] in_cols_of(input logic [2:0] tw, input logic wino_s2,
                                                  input logic stride2, input logic [DIM_W-1:0] k,
                                                  input tile_t ntc);
    return ((DIM_W'(tile_px(wino_s2, tw, ntc)) - DIM_W'(1)) << stride2) + k;
  endfunction

  // Count last-strip batch rows
  assign batch_max = (i_cfg.mode == MODE_WINO4) ? CNT_W'(SEG_WINO4) : CNT_W'(BATCH_MAX);
  assign row_step = (ntc_r > TILE_W'(BATCH_MAX)) ? 8'd0 :
      (i_cfg.pool_pairs ? 8'(ntc_r << 1) : 8'(ntc_r));
  assign rows_done = (ntc_r == i_cfg.strip_tc) || (row_step == 0) ||
      (ntc_r > TILE_W'(batch_max)) || (9'(sum_r) + 9'(row_step) > 9'(batch_max));

  // Work out the strip one step a cycle, for timing
  // With pooling and an odd output width, a last strip of one tile column can hold no
  // pooled column. It is skipped, because its store would be empty.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      tc0_r <= '0;
      ntc_r <= '0;
      rows_r <= '0;
      sum_r <= '0;
      phase_r <= '0;
      first_r <= 1'b0;
      last_r <= 1'b0;
      next_tc0_r <= '0;
      next_ntc_r <= '0;
      in_x0_r <= '0;
      next_in_x0_r <= '0;
      in_cols_r <= '0;
      next_in_cols_r <= '0;
      store_col0_r <= '0;
      store_cols_r <= '0;
    end else if (i_first) begin
      tc0_r   <= '0;
      sum_r   <= '0;
      phase_r <= '0;
      first_r <= 1'b1;
    end else if (i_next) begin
      tc0_r   <= next_tc0_r;
      ntc_r   <= next_ntc_r;
      rows_r  <= (next_ntc_r == i_cfg.strip_tc) ? i_cfg.batch_rows : '0;
      sum_r   <= '0;
      phase_r <= '0;
    end else if (i_step) begin
      unique case (phase_r)
        2'd0: begin
          if (first_r) begin
            ntc_r  <= i_cfg.strip_tc;
            rows_r <= i_cfg.batch_rows;
          end
          first_r <= 1'b0;
          next_tc0_r <= tc0_r + i_cfg.strip_tc;
          in_x0_r <= in_x0_of(tw_log, i_cfg.wino_s2, i_cfg.stride2, i_cfg.pad, tc0_r);
          store_col0_r <= i_cfg.pooled ? tile_px(
              i_cfg.wino_s2, tw_log, tc0_r
          ) >> 1 : tile_px(
              i_cfg.wino_s2, tw_log, tc0_r
          );
        end
        2'd1: begin
          next_ntc_r <= ((i_cfg.tc - next_tc0_r) < i_cfg.strip_tc) ? (i_cfg.tc - next_tc0_r) :
              i_cfg.strip_tc;
          last_r <= (next_tc0_r >= i_cfg.tc) || (next_store_col0 >= store_w);
          in_cols_r <= in_cols_of(tw_log, i_cfg.wino_s2, i_cfg.stride2, k_size, ntc_r);
          next_in_x0_r <= in_x0_of(tw_log, i_cfg.wino_s2, i_cfg.stride2, i_cfg.pad, next_tc0_r);
          store_cols_r <= ((store_w - store_col0_r) < store_cols_full) ?
              (store_w - store_col0_r) : store_cols_full;
        end
        2'd2: begin
          next_in_cols_r <= in_cols_of(tw_log, i_cfg.wino_s2, i_cfg.stride2, k_size, next_ntc_r);
        end
        default: begin
          if (!rows_done) begin
            sum_r  <= sum_r + row_step;
            rows_r <= rows_r + CNT_W'(1);
          end
        end
      endcase
      if (phase_r != 2'd3) phase_r <= phase_r + 2'd1;
    end
  end

  assign o_done = (phase_r == 2'd3) && rows_done;
  assign o_tc0 = tc0_r;
  assign o_ntc = ntc_r;
  assign o_rows = rows_r;
  assign o_last = last_r;
  assign o_next_tc0 = next_tc0_r;
  assign o_next_ntc = next_ntc_r;
  assign o_in_x0 = in_x0_r;
  assign o_in_cols = in_cols_r;
  assign o_next_in_x0 = next_in_x0_r;
  assign o_next_in_cols = next_in_cols_r;
  assign o_store_col0 = store_col0_r;
  assign o_store_cols = store_cols_r;

  // Check strip geometry
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   o_done |-> (ntc_r == i_cfg.strip_tc) || last_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   o_done |-> (ntc_r != 0) && (store_cols_r != 0));

endmodule
