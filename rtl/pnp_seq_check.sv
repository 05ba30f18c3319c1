// Descriptor checks and layer geometry

module pnp_seq_check
  import pnp_pkg::*;
  import pnp_seq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_valid,
    input desc_t i_desc,
    input idx_t i_desc_idx,
    output logic o_ready,
    output logic o_done,
    output logic o_ok,
    output inval_e o_code,
    output idx_t o_desc_idx,
    output desc_t o_desc,
    output layer_cfg_t o_cfg
);

  localparam int unsigned PRODUCTS = 18;
  localparam int unsigned DIV_W = 12;
  localparam int unsigned PROD_W = 48;
  localparam int unsigned EXT_W = 34;
  localparam int unsigned SPAD_TOP = 1 << SPAD_AW;
  localparam int unsigned WGT_HALF_BYTES = WBUF_HALF_WORDS * (WBUF_WW / 8);
  localparam int unsigned DIM_MAX = 4096;
  localparam int unsigned CH_MAX = 8192;
  localparam int unsigned BLOCKS_MAX = 32;

  typedef enum logic [3:0] {
    CK_IDLE,
    CK_SIZE,
    CK_COLS,
    CK_ROWS,
    CK_TILE,
    CK_CHUNKS,
    CK_SPLIT,
    CK_MUL,
    CK_BATCH,
    CK_EXT,
    CK_SPAN,
    CK_RESULT,
    CK_DONE
  } ck_state_e;

  // Product numbers
  typedef enum logic [4:0] {
    P_IN_PLANES,
    P_IN_ROWS,
    P_RES_PLANES,
    P_RES_ROWS,
    P_OUT_PLANES,
    P_OUT_ROWS,
    P_SRC_PLANES,
    P_SRC_ROWS,
    P_DST_PLANES,
    P_DST_ROWS,
    P_OB_WORDS,
    P_GROUP_WORDS,
    P_CHUNK_WORDS,
    P_IN_STRIDE,
    P_RES_STRIDE,
    P_OUT_STRIDE,
    P_CHUNK_WGT,
    P_CHUNK_PLANE
  } product_e;

  ck_state_e state_r;
  desc_t desc_r;
  idx_t idx_r;

  // Sizes
  logic k3_r;
  logic direct_r;
  logic s2w_r;
  logic [17:0] out_w_r;
  logic [17:0] out_h_r;
  logic [13:0] ib_r;
  logic [13:0] ob_r;
  logic [13:0] np_r;
  logic [2:0] tw_log_r;
  logic [1:0] th_log_r;
  logic [17:0] tc_r;
  logic [17:0] stc_r;
  // Tile rows past 4,096 cannot pass the size check
  /* verilator lint_off UNUSEDSIGNAL */
  logic [17:0] tr_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [17:0] band_in_rows_r;
  logic [17:0] band_in_cols_r;
  logic [17:0] in_wpr_r;
  logic [17:0] res_wpr_r;
  logic [17:0] out_wpr_r;
  logic [13:0] in_planes_r;
  logic [13:0] ro_planes_r;
  logic [17:0] res_rows_r;
  logic [17:0] out_rows_r;
  logic [5:0] pair_words_r;
  logic [17:0] dst_w_r;
  logic [17:0] dst_words;
  logic [17:0] dst_h_r;
  logic [DIM_W-1:0] eff_w_r;
  logic [DIM_W-1:0] eff_h_r;
  logic [14:0] fail_r;

  // Products
  logic [PRODUCTS-1:0][PROD_W-1:0] prod_r;
  logic [4:0] prod_idx_r;
  logic prod_issued_r;
  logic mul_start;
  logic mul_busy;
  logic [31:0] mul_a;
  logic [15:0] mul_b;
  logic [PROD_W-1:0] mul_p;

  // Divider, one quotient bit a cycle
  logic [DIV_W-1:0] div_quo_r;
  logic [DIV_W-1:0] div_rem_r;
  logic [DIV_W-1:0] div_den_r;
  logic [3:0] div_cnt_r;
  logic [DIV_W:0] div_shift;
  logic div_fits;
  logic div_last;
  logic [DIV_W-1:0] div_quo_nxt;
  logic [DIV_W-1:0] div_rem_nxt;

  // Balanced chunks: n = ceil(IB/BLOCKS) chunks, the first IB mod n of them one block larger
  logic [DIV_W-1:0] chunks_r;
  logic [DIV_W-1:0] chunk_max_r;
  blk_t chunk_big_r;

  // With SPARSE the chunks are counted in pairs of input blocks, and a chunk of
  // max pairs holds twice as many blocks, at most IB
  logic [DIV_W-1:0] pair_den;
  logic [DIV_W-1:0] chunk_blocks_r;

  // Batch rows by repeated addition
  logic [7:0] batch_rows_r;
  logic [8:0] batch_sum_r;
  logic [7:0] batch_step;
  logic [7:0] batch_max;

  logic [17:0] k_size;
  logic [17:0] w_num;
  logic [17:0] h_num;
  logic [17:0] h_eff;
  logic [17:0] tile_w;
  logic [17:0] tile_h;
  logic [17:0] band_px;
  logic [17:0] strip_px;
  logic [17:0] eff_w_full;
  logic [17:0] eff_h_full;

  logic [EXT_W-1:0] in_off_c;
  logic [EXT_W-1:0] res_off_c;
  logic [EXT_W-1:0] out_off_c;
  logic [EXT_W-1:0] src_last_c;
  logic [EXT_W-1:0] dst_last_c;
  logic [1:0][EXT_W-1:0] in_off_save;
  logic [1:0][EXT_W-1:0] res_off_save;
  logic [1:0][EXT_W-1:0] out_off_save;
  logic [1:0][EXT_W-1:0] src_last_save;
  logic [1:0][EXT_W-1:0] dst_last_save;
  logic [EXT_W-1:0] in_off;
  logic [EXT_W-1:0] res_off;
  logic [EXT_W-1:0] out_off;
  logic [EXT_W-1:0] src_last;
  logic [EXT_W-1:0] dst_last;
  logic src_beyond_r;
  logic dst_beyond_r;
  logic src_past;
  logic dst_past;
  spans_t spans;
  spans_t spans_r;
  logic fit_fail;
  logic fit_fail_r;
  logic overlap_fail;
  logic group_fail;
  logic group_fail_r;
  logic pitch_fail;
  logic pitch_fail_r;
  inval_e first_code;
  logic any_fail;

  // Early sizes
  assign k_size = k3_r ? 18'd3 : 18'd1;
  assign w_num = 18'(desc_r.in_w) + (desc_r.pad ? 18'd2 : 18'd0) - k_size;
  assign h_num = 18'(desc_r.in_h) + (desc_r.pad ? 18'd2 : 18'd0) - k_size;
  assign tile_w = 18'd1 << tw_log_r;
  assign tile_h = 18'd1 << th_log_r;
  assign h_eff = (desc_r.post.pool != POOL_NONE) ? {out_h_r[17:1], 1'b0} : out_h_r;
  assign band_px = 18'(tile_px(s2w_r, 3'(th_log_r), TILE_W'(desc_r.band_rows)));
  assign strip_px = 18'(tile_px(s2w_r, tw_log_r, TILE_W'(stc_r)));

  // Stride-2 F(2x2) loads read only the pixels that stored outputs need
  assign eff_w_full = (out_w_r << 1) + 18'd1 - (desc_r.pad ? 18'd1 : 18'd0);
  assign eff_h_full = (out_h_r << 1) + 18'd1 - (desc_r.pad ? 18'd1 : 18'd0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      state_r <= CK_IDLE;
      desc_r <= '0;
      idx_r <= '0;
      k3_r <= 1'b0;
      direct_r <= 1'b0;
      s2w_r <= 1'b0;
      out_w_r <= '0;
      out_h_r <= '0;
      ib_r <= '0;
      ob_r <= '0;
      np_r <= '0;
      tw_log_r <= '0;
      th_log_r <= '0;
      tc_r <= '0;
      stc_r <= '0;
      tr_r <= '0;
      band_in_rows_r <= '0;
      band_in_cols_r <= '0;
      in_wpr_r <= '0;
      res_wpr_r <= '0;
      out_wpr_r <= '0;
      in_planes_r <= '0;
      ro_planes_r <= '0;
      res_rows_r <= '0;
      out_rows_r <= '0;
      pair_words_r <= '0;
      dst_w_r <= '0;
      dst_h_r <= '0;
      eff_w_r <= '0;
      eff_h_r <= '0;
      fail_r <= '0;
      prod_r <= '0;
      prod_idx_r <= '0;
      prod_issued_r <= 1'b0;
      batch_rows_r <= '0;
      batch_sum_r <= '0;
      div_quo_r <= '0;
      div_rem_r <= '0;
      div_den_r <= '0;
      div_cnt_r <= '0;
      chunks_r <= '0;
      chunk_max_r <= '0;
      chunk_big_r <= '0;
      chunk_blocks_r <= '0;
    end else begin
      // Step the divider in its states. The loads of a state below override its last step.
      if (state_r inside {CK_COLS, CK_ROWS, CK_CHUNKS, CK_SPLIT}) begin
        div_quo_r <= div_quo_nxt;
        div_rem_r <= div_rem_nxt;
        div_cnt_r <= div_last ? '0 : div_cnt_r + 4'd1;
      end

      unique case (state_r)
        CK_IDLE: begin
          if (i_valid) begin
            desc_r <= i_desc;
            // Depthwise layers ignore STREAM and KEEP and run in the resident order
            desc_r.stream <= i_desc.stream && (i_desc.mode != MODE_DW);
            desc_r.keep <= i_desc.keep && i_desc.stream && (i_desc.mode != MODE_DW);
            idx_r <= i_desc_idx;
            k3_r <= i_desc.mode inside {MODE_DIRECT, MODE_WINO2, MODE_WINO4, MODE_DW};
            direct_r <= i_desc.mode inside {MODE_DIRECT, MODE_DW, MODE_CONV1, MODE_MATMUL};
            s2w_r <= (i_desc.mode == MODE_WINO2) && i_desc.stride2;
            state_r <= CK_SIZE;
          end
        end

        // Output size and channel blocks
        CK_SIZE: begin
          out_w_r <= w_num[17] ? '0 : (w_num >> desc_r.stride2) + 18'd1;
          out_h_r <= h_num[17] ? '0 : (h_num >> desc_r.stride2) + 18'd1;
          ib_r <= 14'((18'(desc_r.in_c) + 18'd7) >> 3);
          ob_r <= 14'((18'(desc_r.out_c) + 18'd7) >> 3);
          np_r <= 14'((18'(desc_r.in_c) + 18'd15) >> 4);
          tw_log_r <= tile_w_log(desc_r.mode);
          th_log_r <= tile_h_log(desc_r.mode);
          unique case (desc_r.mode)
            MODE_CONV1, MODE_MATMUL: pair_words_r <= desc_r.fp16 ? 6'd4 : 6'd2;
            MODE_DW: pair_words_r <= desc_r.fp16 ? 6'd5 : 6'd3;
            default: pair_words_r <= desc_r.fp16 ? 6'd36 : 6'd18;
          endcase
          if (desc_r.sparse) pair_words_r <= 6'(SPARSE_SET_WORDS);

          // Divide OUT_W + 2 by three for the stride-2 tile columns
          div_quo_r <= DIV_W'((w_num >> 1) + 18'd3);
          div_rem_r <= '0;
          div_den_r <= DIV_W'(3);
          state_r   <= s2w_r ? CK_COLS : CK_TILE;
        end

        // Stride-2 tile columns, then load OUT_H + 2 for the rows
        CK_COLS: begin
          if (div_last) begin
            tc_r <= 18'(div_quo_nxt);
            div_quo_r <= DIV_W'((h_num >> 1) + 18'd3);
            div_rem_r <= '0;
            state_r <= CK_ROWS;
          end
        end

        // Stride-2 tile rows
        CK_ROWS: begin
          if (div_last) begin
            tr_r <= 18'(div_quo_nxt);
            state_r <= CK_TILE;
          end
        end

        // Tiles, band and region shapes; checks 1 to 9
        CK_TILE: begin
          if (!s2w_r) begin
            tc_r <= (out_w_r + tile_w - 18'd1) >> tw_log_r;
            tr_r <= (h_eff + tile_h - 18'd1) >> th_log_r;
          end
          eff_w_r <= (s2w_r && (eff_w_full < 18'(desc_r.in_w))) ? DIM_W'(eff_w_full) : desc_r.in_w;
          eff_h_r <= (s2w_r && (eff_h_full < 18'(desc_r.in_h))) ? DIM_W'(eff_h_full) : desc_r.in_h;
          band_in_rows_r <= ((band_px - 18'd1) << desc_r.stride2) + k_size;
          res_rows_r <= band_px;
          out_rows_r <= (desc_r.post.pool != POOL_NONE) ? band_px >> 1 : band_px;
          in_planes_r <= (desc_r.stream && !desc_r.keep) ?
              ((14'(desc_r.blocks) < ib_r) ? 14'(desc_r.blocks) : ib_r) :
              (desc_r.mode == MODE_DW ? 14'(desc_r.blocks) : ib_r);
          ro_planes_r <= desc_r.stream ? ob_r : 14'(desc_r.blocks);
          dst_w_r <= (desc_r.post.pool != POOL_NONE) ? out_w_r >> 1 : out_w_r;
          dst_h_r <= (desc_r.post.pool != POOL_NONE) ? out_h_r >> 1 : out_h_r;
          fail_r <= '0;
          fail_r[4'(INV_MODE)] <= desc_r.mode_bad;
          fail_r[4'(INV_FMT_MODE)] <= ((desc_r.mode == MODE_WINO4) && !desc_r.fp16) ||
              (desc_r.sparse && (desc_r.fp16 || (desc_r.mode != MODE_WINO2)));
          fail_r[4'(INV_STRIDE_MODE)] <= desc_r.stride2 &&
              ((desc_r.mode inside {MODE_WINO4, MODE_MATMUL}) || desc_r.sparse);
          fail_r[4'(INV_PAD_MODE)] <= desc_r.pad && (desc_r.mode inside {MODE_CONV1, MODE_MATMUL});
          fail_r[4'(INV_POOL)] <= (desc_r.post.pool == pool_e'(2'd3)) ||
              ((desc_r.post.pool != POOL_NONE) &&
               ((out_w_r < 18'd2) || (out_h_r < 18'd2) || s2w_r));
          fail_r[4'(INV_SIZE)] <= (desc_r.in_w == 0) || (desc_r.in_w > DIM_W'(DIM_MAX)) ||
              (desc_r.in_h == 0) || (desc_r.in_h > DIM_W'(DIM_MAX)) || (out_w_r == 0) ||
              (out_h_r == 0) || ((desc_r.mode == MODE_MATMUL) && (desc_r.in_h != DIM_W'(1)));
          fail_r[4'(INV_CHANNELS)] <= (desc_r.in_c == 0) || (desc_r.in_c > DIM_W'(CH_MAX)) ||
              (desc_r.out_c == 0) || (desc_r.out_c > DIM_W'(CH_MAX)) ||
              ((desc_r.mode == MODE_DW) && (desc_r.in_c != desc_r.out_c));
          fail_r[4'(INV_BAND)] <= (desc_r.band_rows == 0) ||
              (desc_r.band_rows[0] && direct_r && (desc_r.post.pool != POOL_NONE));
          fail_r[4'(INV_BLOCKS)] <= (desc_r.blocks == 0) ||
              (!desc_r.stream && (desc_r.blocks > 8'(BLOCKS_MAX))) ||
              (desc_r.sparse && desc_r.stream && desc_r.blocks[0] &&
               (14'(desc_r.blocks) < ib_r));
          fail_r[4'(INV_STRIP)] <= desc_r.strip_tiles[0];
          prod_idx_r <= '0;
          prod_issued_r <= 1'b0;
          if (desc_r.sparse) begin
            div_quo_r <= DIV_W'(np_r) + pair_den - DIV_W'(1);
            div_den_r <= pair_den;
          end else begin
            div_quo_r <= DIV_W'(ib_r) + DIV_W'(desc_r.blocks) - DIV_W'(1);
            div_den_r <= DIV_W'(desc_r.blocks);
          end
          div_rem_r <= '0;
          state_r   <= desc_r.stream ? CK_CHUNKS : CK_MUL;
        end

        // Chunk count
        CK_CHUNKS: begin
          if (div_last) begin
            chunks_r  <= div_quo_nxt;
            div_den_r <= div_quo_nxt;
            div_quo_r <= desc_r.sparse ? DIV_W'(np_r) : DIV_W'(ib_r);
            div_rem_r <= '0;
            state_r   <= CK_SPLIT;
          end
        end

        // Blocks per chunk and the number of large chunks
        CK_SPLIT: begin
          if (div_last) state_r <= CK_MUL;
        end

        // Products one after another through the serial multiplier; the regions
        // hold one column strip, and the sizes below settle long before the products end
        CK_MUL: begin
          chunk_max_r <= (div_rem_r != 0) ? div_quo_r + DIV_W'(1) : div_quo_r;
          chunk_big_r <= BLK_W'((div_rem_r != 0) ? div_rem_r : chunks_r);
          chunk_blocks_r <= !desc_r.sparse ? chunk_max_r :
              (((chunk_max_r << 1) < DIV_W'(ib_r)) ? chunk_max_r << 1 : DIV_W'(ib_r));
          stc_r <= ((desc_r.strip_tiles == 0) || (18'(desc_r.strip_tiles) >= tc_r)) ? tc_r :
              18'(desc_r.strip_tiles);
          in_wpr_r <= desc_r.fp16 ? band_in_cols_r : (band_in_cols_r + 18'd1) >> 1;
          res_wpr_r <= desc_r.fp16 ? strip_px : (strip_px + 18'd1) >> 1;
          out_wpr_r <= (desc_r.post.pool != POOL_NONE) ?
              (desc_r.fp16 ? strip_px >> 1 : ((strip_px >> 1) + 18'd1) >> 1) :
              (desc_r.fp16 ? strip_px : (strip_px + 18'd1) >> 1);
          band_in_cols_r <= ((strip_px - 18'd1) << desc_r.stride2) + k_size;
          if (!prod_issued_r) begin
            prod_issued_r <= 1'b1;
          end else if (!mul_busy) begin
            prod_r[prod_idx_r] <= mul_p;
            prod_issued_r <= 1'b0;
            prod_idx_r <= prod_idx_r + 5'd1;
            if (prod_idx_r == 5'(PRODUCTS - 1)) begin
              batch_rows_r <= '0;
              batch_sum_r <= '0;
              state_r <= CK_BATCH;
            end
          end
        end

        // Whole tile rows (or row pairs) per batch, without a divider
        CK_BATCH: begin
          if ((batch_step == 0) || (stc_r > 18'(batch_max)) ||
              (batch_sum_r + 9'(batch_step) > 9'(batch_max))) begin
            state_r <= CK_EXT;
          end else begin
            batch_sum_r  <= batch_sum_r + 9'(batch_step);
            batch_rows_r <= batch_rows_r + 8'd1;
          end
        end

        CK_EXT: begin
          state_r <= CK_SPAN;
        end

        CK_SPAN: begin
          state_r <= CK_RESULT;
        end

        CK_RESULT: begin
          state_r <= CK_DONE;
        end

        CK_DONE: begin
          state_r <= CK_IDLE;
        end

        default: state_r <= CK_IDLE;
      endcase
    end
  end

  // Operands of each product
  always_comb begin
    mul_a = '0;
    mul_b = '0;
    unique case (product_e'(prod_idx_r))
      P_IN_PLANES: begin
        mul_a = 32'(desc_r.in_pp);
        mul_b = 16'(in_planes_r - 14'd1);
      end
      P_IN_ROWS: begin
        mul_a = 32'(desc_r.in_rp);
        mul_b = 16'(band_in_rows_r - 18'd1);
      end
      P_RES_PLANES: begin
        mul_a = 32'(desc_r.res_pp);
        mul_b = 16'(ro_planes_r - 14'd1);
      end
      P_RES_ROWS: begin
        mul_a = 32'(desc_r.res_rp);
        mul_b = 16'(res_rows_r - 18'd1);
      end
      P_OUT_PLANES: begin
        mul_a = 32'(desc_r.out_pp);
        mul_b = 16'(ro_planes_r - 14'd1);
      end
      P_OUT_ROWS: begin
        mul_a = 32'(desc_r.out_rp);
        mul_b = 16'(out_rows_r - 18'd1);
      end
      P_SRC_PLANES: begin
        mul_a = desc_r.in_plane_pitch;
        mul_b = 16'(ib_r - 14'd1);
      end
      P_SRC_ROWS: begin
        mul_a = desc_r.in_row_pitch;
        mul_b = 16'(desc_r.in_h - 16'd1);
      end
      P_DST_PLANES: begin
        mul_a = desc_r.out_plane_pitch;
        mul_b = 16'(ob_r - 14'd1);
      end
      P_DST_ROWS: begin
        mul_a = desc_r.out_row_pitch;
        mul_b = 16'(dst_h_r - 18'd1);
      end
      P_OB_WORDS: begin
        mul_a = 32'(pair_words_r);
        mul_b = (desc_r.mode == MODE_DW) ? 16'd1 : (desc_r.sparse ? 16'(np_r) : 16'(ib_r));
      end
      P_GROUP_WORDS: begin
        mul_a = 32'(prod_r[P_OB_WORDS]);
        mul_b = (14'(desc_r.blocks) < ob_r) ? 16'(desc_r.blocks) : 16'(ob_r);
      end
      P_CHUNK_WORDS: begin
        mul_a = 32'(pair_words_r);
        mul_b = (14'(desc_r.blocks) < ib_r) ? 16'(desc_r.blocks) : 16'(ib_r);
        if (desc_r.sparse) mul_b = (mul_b + 16'd1) >> 1;
      end
      P_IN_STRIDE: begin
        mul_a = desc_r.in_plane_pitch;
        mul_b = desc_r.stream ? 16'(chunk_blocks_r) : 16'(desc_r.blocks);
      end
      P_CHUNK_WGT: begin
        mul_a = 32'(pair_words_r);
        mul_b = 16'(chunk_max_r);
      end
      P_CHUNK_PLANE: begin
        mul_a = 32'(desc_r.in_pp);
        mul_b = 16'(chunk_blocks_r);
      end
      P_RES_STRIDE: begin
        mul_a = desc_r.res_plane_pitch;
        mul_b = 16'(desc_r.blocks);
      end
      P_OUT_STRIDE: begin
        mul_a = desc_r.out_plane_pitch;
        mul_b = 16'(desc_r.blocks);
      end
      default: begin
        mul_a = '0;
        mul_b = '0;
      end
    endcase
  end

  assign mul_start = (state_r == CK_MUL) && !prod_issued_r;

  pnp_seq_mul #(
      .A_W(32),
      .B_W(16),
      .DIGIT_W(2)
  ) u_mul (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(mul_start),
      .i_a(mul_a),
      .i_b(mul_b),
      .o_busy(mul_busy),
      .o_p(mul_p)
  );

  // Restoring division step
  assign div_shift = {div_rem_r, div_quo_r[DIV_W-1]};
  assign div_fits = div_shift >= {1'b0, div_den_r};
  assign div_quo_nxt = {div_quo_r[DIV_W-2:0], div_fits};
  assign div_rem_nxt = div_fits ? DIV_W'(div_shift - {1'b0, div_den_r}) : DIV_W'(div_shift);
  assign div_last = (div_cnt_r == 4'(DIV_W - 1));

  // Pairs per chunk with SPARSE, one chunk when BLOCKS covers IB
  assign pair_den = (14'(desc_r.blocks) >= ib_r) ? DIV_W'(np_r) : DIV_W'(desc_r.blocks >> 1);

  // Batch limits: 64 tiles, 16 in F(4x4), two rows a step with pooled pairs
  assign batch_max = (desc_r.mode == MODE_WINO4) ? 8'd16 : 8'(BATCH_MAX);
  assign batch_step = (stc_r > 18'(BATCH_MAX)) ? 8'd0 :
      ((direct_r && (desc_r.post.pool != POOL_NONE)) ? 8'(stc_r << 1) : 8'(stc_r));

  // Reduce three addends to a sum and a carry word
  function automatic logic [1:0][EXT_W-1:0] carry_save(
      input logic [EXT_W-1:0] a, input logic [EXT_W-1:0] b, input logic [EXT_W-1:0] c);
    return {((a & b) | (a & c) | (b & c)) << 1, a ^ b ^ c};
  endfunction

  // Add one more addend to a sum and carry pair
  function automatic logic [1:0][EXT_W-1:0] carry_save_more(input logic [1:0][EXT_W-1:0] pair,
                                                            input logic [EXT_W-1:0] c);
    return carry_save(pair[0], pair[1], c);
  endfunction

  // Region extents, as offsets of the last word from the base
  // Each extent is reduced to two words and added by carry select. Added as
  // written, synthesis built these sums as ripple chains that missed the clock
  // in the timing of the whole design.
  assign in_off_save = carry_save_more(
      carry_save(EXT_W'(prod_r[P_IN_PLANES]), EXT_W'(prod_r[P_IN_ROWS]), EXT_W'(in_wpr_r)), '1
  );
  assign res_off_save = carry_save_more(
      carry_save(EXT_W'(prod_r[P_RES_PLANES]), EXT_W'(prod_r[P_RES_ROWS]), EXT_W'(res_wpr_r)), '1
  );
  assign out_off_save = carry_save_more(
      carry_save(EXT_W'(prod_r[P_OUT_PLANES]), EXT_W'(prod_r[P_OUT_ROWS]), EXT_W'(out_wpr_r)), '1
  );

  // Last bytes of the resident tensors; the store writes whole words
  assign dst_words = desc_r.fp16 ? dst_w_r : (dst_w_r + 18'd1) >> 1;
  assign src_last_save = carry_save_more(
      carry_save_more(
          carry_save(
              EXT_W'(desc_r.in_addr[19:0]), EXT_W'(prod_r[P_SRC_PLANES]), EXT_W'(prod_r[P_SRC_ROWS])
          ),
          EXT_W'(desc_r.in_w) << (desc_r.fp16 ? 4 : 3)
      ),
      '1
  );
  assign dst_last_save = carry_save_more(
      carry_save_more(
          carry_save(
              EXT_W'(desc_r.out_addr[19:0]),
              EXT_W'(prod_r[P_DST_PLANES]),
              EXT_W'(prod_r[P_DST_ROWS])
          ),
          EXT_W'(dst_words) << 4
      ),
      '1
  );

  pnp_csel_add #(
      .WIDTH(EXT_W),
      .LOW_W(EXT_W / 2)
  ) u_in_off (
      .i_clk(i_clk),
      .i_a  (in_off_save[0]),
      .i_b  (in_off_save[1]),
      .o_sum(in_off_c)
  );

  pnp_csel_add #(
      .WIDTH(EXT_W),
      .LOW_W(EXT_W / 2)
  ) u_res_off (
      .i_clk(i_clk),
      .i_a  (res_off_save[0]),
      .i_b  (res_off_save[1]),
      .o_sum(res_off_c)
  );

  pnp_csel_add #(
      .WIDTH(EXT_W),
      .LOW_W(EXT_W / 2)
  ) u_out_off (
      .i_clk(i_clk),
      .i_a  (out_off_save[0]),
      .i_b  (out_off_save[1]),
      .o_sum(out_off_c)
  );

  pnp_csel_add #(
      .WIDTH(EXT_W),
      .LOW_W(EXT_W / 2)
  ) u_src_last (
      .i_clk(i_clk),
      .i_a  (src_last_save[0]),
      .i_b  (src_last_save[1]),
      .o_sum(src_last_c)
  );

  pnp_csel_add #(
      .WIDTH(EXT_W),
      .LOW_W(EXT_W / 2)
  ) u_dst_last (
      .i_clk(i_clk),
      .i_a  (dst_last_save[0]),
      .i_b  (dst_last_save[1]),
      .o_sum(dst_last_c)
  );

  // A pitch product of 2^32 bytes or more alone runs past the scratchpad. It is
  // flagged apart from the sums, which would wrap in EXT_W bits.
  assign src_past = src_beyond_r || (src_last >= EXT_W'(SPAD_TOP * 16));
  assign dst_past = dst_beyond_r || (dst_last >= EXT_W'(SPAD_TOP * 16));

  function automatic span_t make_span(input logic used, input spad_addr_t base,
                                      input logic [EXT_W-1:0] off);
    span_t s;
    logic [EXT_W-1:0] hi;
    hi = EXT_W'(base) + off;
    s.used = used;
    s.lo = base;
    s.hi = (hi >= EXT_W'(SPAD_TOP)) ? '1 : hi[SPAD_AW-1:0];
    return s;
  endfunction

  function automatic logic runs_past(input spad_addr_t base, input logic [EXT_W-1:0] off);
    return (EXT_W'(base) + off) >= EXT_W'(SPAD_TOP);
  endfunction

  always_comb begin
    spans[0] = make_span(1'b1, desc_r.in_base[0], in_off);
    spans[1] = make_span(1'b1, desc_r.in_base[1], in_off);
    spans[2] = make_span(desc_r.post.res_en, desc_r.res_base[0], res_off);
    spans[3] = make_span(desc_r.post.res_en, desc_r.res_base[1], res_off);
    spans[4] = make_span(1'b1, desc_r.out_base[0], out_off);
    spans[5] = make_span(1'b1, desc_r.out_base[1], out_off);
    spans[6].used = desc_r.src_spad;
    spans[6].lo = desc_r.in_addr[19:4];
    spans[6].hi = src_past ? '1 : src_last[19:4];
    spans[7].used = desc_r.dst_spad;
    spans[7].lo = desc_r.out_addr[19:4];
    spans[7].hi = dst_past ? '1 : dst_last[19:4];
  end

  // Extents, then spans and fits, each a stage of their own for timing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      in_off <= '0;
      res_off <= '0;
      out_off <= '0;
      src_last <= '0;
      dst_last <= '0;
      src_beyond_r <= 1'b0;
      dst_beyond_r <= 1'b0;
      spans_r <= '0;
      fit_fail_r <= 1'b0;
      group_fail_r <= 1'b0;
      pitch_fail_r <= 1'b0;
    end else if (state_r == CK_EXT) begin
      in_off <= in_off_c;
      res_off <= res_off_c;
      out_off <= out_off_c;
      src_last <= src_last_c;
      dst_last <= dst_last_c;
      src_beyond_r <= (prod_r[P_SRC_PLANES][PROD_W-1:32] != 0) ||
          (prod_r[P_SRC_ROWS][PROD_W-1:32] != 0);
      dst_beyond_r <= (prod_r[P_DST_PLANES][PROD_W-1:32] != 0) ||
          (prod_r[P_DST_ROWS][PROD_W-1:32] != 0);
    end else if (state_r == CK_SPAN) begin
      spans_r <= spans;
      fit_fail_r <= fit_fail;
      group_fail_r <= group_fail;
      pitch_fail_r <= pitch_fail;
    end
  end

  // Checks 10 to 13
  always_comb begin
    fit_fail = runs_past(desc_r.in_base[0], in_off) || runs_past(desc_r.in_base[1], in_off) ||
        runs_past(desc_r.out_base[0], out_off) || runs_past(desc_r.out_base[1], out_off) ||
        (desc_r.post.res_en &&
         (runs_past(desc_r.res_base[0], res_off) || runs_past(desc_r.res_base[1], res_off))) ||
        (desc_r.src_spad && src_past) || (desc_r.dst_spad && dst_past);
    overlap_fail = 1'b0;
    for (int a = 0; a < 6; a++) begin
      for (int b = a + 1; b < SPANS; b++) begin
        overlap_fail |= span_overlap(spans_r[a], spans_r[b]);
      end
    end
    group_fail = desc_r.stream ?
        ((prod_r[P_CHUNK_WORDS] << 5) > PROD_W'(WGT_HALF_BYTES)) :
        ((prod_r[P_GROUP_WORDS] << 5) > PROD_W'(WGT_HALF_BYTES)) ||
        ((32'(desc_r.blocks) * 32'(LANES)) > 32'(PAR_RECORDS));
    pitch_fail = (18'(desc_r.in_rp) < in_wpr_r) ||
        ((in_planes_r > 14'd1) &&
         (PROD_W'(desc_r.in_pp) < prod_r[P_IN_ROWS] + PROD_W'(desc_r.in_rp))) ||
        (18'(desc_r.out_rp) < out_wpr_r) ||
        ((ro_planes_r > 14'd1) &&
         (PROD_W'(desc_r.out_pp) < prod_r[P_OUT_ROWS] + PROD_W'(desc_r.out_rp))) ||
        (desc_r.post.res_en && ((18'(desc_r.res_rp) < res_wpr_r) ||
         ((ro_planes_r > 14'd1) &&
          (PROD_W'(desc_r.res_pp) < prod_r[P_RES_ROWS] + PROD_W'(desc_r.res_rp)))));
  end

  // First failing check in number order
  always_comb begin
    first_code = inval_e'(8'd0);
    any_fail   = 1'b0;
    for (int n = int'(INV_STRIP); n >= int'(INV_MODE); n--) begin
      logic bad;
      unique case (n)
        int'(INV_REGION_FIT): bad = fit_fail_r;
        int'(INV_OVERLAP): bad = overlap_fail;
        int'(INV_GROUP_FIT): bad = group_fail_r;
        int'(INV_PITCH): bad = pitch_fail_r;
        default: bad = fail_r[n];
      endcase
      if (bad) begin
        first_code = inval_e'(8'(n));
        any_fail   = 1'b1;
      end
    end
  end

  // Results
  assign o_ready = (state_r == CK_IDLE);
  assign o_done = (state_r == CK_DONE);
  assign o_desc_idx = idx_r;
  assign o_desc = desc_r;

  logic ok_r;
  inval_e code_r;
  layer_cfg_t cfg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      ok_r   <= 1'b0;
      code_r <= inval_e'(8'd0);
      cfg_r  <= '0;
    end else if (state_r == CK_RESULT) begin
      ok_r <= !any_fail;
      code_r <= first_code;
      cfg_r.desc_idx <= idx_r;
      cfg_r.mode <= desc_r.mode;
      cfg_r.fp16 <= desc_r.fp16;
      cfg_r.stride2 <= desc_r.stride2;
      cfg_r.wino_s2 <= s2w_r;
      cfg_r.sparse <= desc_r.sparse;
      cfg_r.pad <= desc_r.pad;
      cfg_r.stream <= desc_r.stream;
      cfg_r.src_spad <= desc_r.src_spad;
      cfg_r.dst_spad <= desc_r.dst_spad;
      cfg_r.pooled <= desc_r.post.pool != POOL_NONE;
      cfg_r.pool_pairs <= direct_r && (desc_r.post.pool != POOL_NONE);
      cfg_r.res_en <= desc_r.post.res_en;
      cfg_r.band_rows <= desc_r.band_rows;
      cfg_r.blocks <= desc_r.blocks;
      cfg_r.out_w <= TILE_W'(out_w_r);
      cfg_r.out_h <= TILE_W'(out_h_r);
      cfg_r.tc <= TILE_W'(tc_r);
      cfg_r.tr <= TILE_W'(tr_r);
      cfg_r.ib <= BLK_W'(ib_r);
      cfg_r.ob <= BLK_W'(ob_r);
      cfg_r.batch_rows <= CNT_W'(batch_rows_r);
      cfg_r.strip_tc <= TILE_W'(stc_r);
      cfg_r.pair_words <= pair_words_r;
      cfg_r.group_pair_words <= 16'(prod_r[P_OB_WORDS]);
      cfg_r.in_mask_last <= (desc_r.in_c[2:0] == 3'd0) ? '1 :
          LANES'((9'd1 << desc_r.in_c[2:0]) - 9'd1);
      cfg_r.out_mask_last <= (desc_r.out_c[2:0] == 3'd0) ? '1 :
          LANES'((9'd1 << desc_r.out_c[2:0]) - 9'd1);
      cfg_r.band_in_rows <= DIM_W'(band_in_rows_r);
      cfg_r.band_in_cols <= DIM_W'(band_in_cols_r);
      cfg_r.eff_w <= eff_w_r;
      cfg_r.eff_h <= eff_h_r;
      cfg_r.in_ext <= SPAD_AW'(in_off);
      cfg_r.res_ext <= SPAD_AW'(res_off);
      cfg_r.out_ext <= SPAD_AW'(out_off);
      cfg_r.group_wgt_bytes <= 32'(prod_r[P_GROUP_WORDS] << 5);
      cfg_r.chunk_wgt_bytes <= 32'(prod_r[P_CHUNK_WGT] << 5);
      cfg_r.ob_wgt_bytes <= 32'(prod_r[P_OB_WORDS] << 5);
      cfg_r.group_in_stride <= addr_t'(prod_r[P_IN_STRIDE]);
      cfg_r.group_res_stride <= addr_t'(prod_r[P_RES_STRIDE]);
      cfg_r.group_out_stride <= addr_t'(prod_r[P_OUT_STRIDE]);
      cfg_r.chunk_in_stride <= addr_t'(prod_r[P_IN_STRIDE]);
      cfg_r.keep <= desc_r.keep;
      cfg_r.chunk_max <= BLK_W'(chunk_blocks_r);
      cfg_r.chunk_big <= chunk_big_r;
      cfg_r.chunk_plane_stride <= SPAD_AW'(prod_r[P_CHUNK_PLANE]);
      cfg_r.spans <= spans_r;
    end
  end

  assign o_ok   = ok_r;
  assign o_code = code_r;
  assign o_cfg  = cfg_r;

  // Handshake and result
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> (o_ok == (o_code == 0)));

  // A valid stride-2 F(2x2) layer has 3x3 tiles that cover its output exactly once
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_done && o_ok && o_cfg.wino_s2 |->
                   (15'(o_cfg.tc) * 15'd3 >= 15'(o_cfg.out_w)) &&
                   (15'(o_cfg.tc) * 15'd3 < 15'(o_cfg.out_w) + 15'd3) &&
                   (15'(o_cfg.tr) * 15'd3 >= 15'(o_cfg.out_h)) &&
                   (15'(o_cfg.tr) * 15'd3 < 15'(o_cfg.out_h) + 15'd3));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_done && o_ok && o_cfg.wino_s2 |-> !o_cfg.pooled && o_cfg.stride2);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && o_ready |=> !o_ready);

  // Divisions start at step zero
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   (state_r inside {CK_SIZE, CK_TILE, CK_MUL}) |-> (div_cnt_r == '0));

  // Check the carry-select extents against the sums as written
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == CK_EXT |->
                   in_off_c == EXT_W'(prod_r[P_IN_PLANES]) + EXT_W'(prod_r[P_IN_ROWS]) +
                   EXT_W'(in_wpr_r) - EXT_W'(1) &&
                   res_off_c == EXT_W'(prod_r[P_RES_PLANES]) + EXT_W'(prod_r[P_RES_ROWS]) +
                   EXT_W'(res_wpr_r) - EXT_W'(1) &&
                   out_off_c == EXT_W'(prod_r[P_OUT_PLANES]) + EXT_W'(prod_r[P_OUT_ROWS]) +
                   EXT_W'(out_wpr_r) - EXT_W'(1) &&
                   src_last_c == EXT_W'(desc_r.in_addr[19:0]) + EXT_W'(prod_r[P_SRC_PLANES]) +
                   EXT_W'(prod_r[P_SRC_ROWS]) + (EXT_W'(desc_r.in_w) << (desc_r.fp16 ? 4 : 3)) -
                   EXT_W'(1) &&
                   dst_last_c == EXT_W'(desc_r.out_addr[19:0]) + EXT_W'(prod_r[P_DST_PLANES]) +
                   EXT_W'(prod_r[P_DST_ROWS]) + (EXT_W'(dst_words) << 4) - EXT_W'(1));

endmodule
