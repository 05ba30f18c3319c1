// Tiler loop nest

module pnp_seq_tiler
  import pnp_pkg::*;
  import pnp_seq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_start,
    input layer_cfg_t i_cfg,
    input desc_t i_desc,
    input tag_t i_tag,
    input logic i_stop,
    input logic i_open,
    input serial_t i_open_serial,
    output logic o_busy,
    output logic o_load_valid,
    output qtask_t o_load,
    input logic i_load_ready,
    output logic o_store_valid,
    output qtask_t o_store,
    input logic i_store_ready,
    output logic o_task_valid,
    output ctask_t o_task,
    input logic i_task_ready
);

  localparam int unsigned SEG_POOL = 32;
  localparam int unsigned SEG_WINO4 = 16;

  tiler_state_e state_r;
  // Only some fields of the layer and descriptor records are used here
  /* verilator lint_off UNUSEDSIGNAL */
  layer_cfg_t cfg_r;
  desc_t desc_r;
  /* verilator lint_on UNUSEDSIGNAL */
  tag_t tag_r;
  serial_t serial_r;

  // Weight group (resident order)
  blk_t ob0_r;
  blk_t nob_r;
  logic [13:0] grp_words_r;
  logic grp_half_r;
  addr_t grp_wgt_addr_r;
  addr_t grp_par_addr_r;
  addr_t grp_in_addr_r;
  addr_t grp_res_addr_r;
  addr_t grp_out_addr_r;

  // Column strips
  logic strip_done;
  tile_t strip_tc0;
  tile_t strip_ntc;
  cnt_t strip_rows;
  tile_t next_tc0;
  tile_t next_ntc;
  logic signed [DIM_W:0] in_x0;
  logic [DIM_W-1:0] in_cols;
  logic signed [DIM_W:0] next_in_x0;
  logic [DIM_W-1:0] next_in_cols;
  tile_t store_col0;
  tile_t store_cols;

  // Band
  tile_t band_tr0_r;
  tile_t band_ntr_r;
  logic band_half_r;
  logic band_first_r;
  logic last_band_r;
  tile_t band_left;
  tile_t band_ntr_nxt;
  logic last_band_nxt;

  // Pixel rows of the band, next band, store and batch
  tile_t band_row0_r;
  tile_t band_rows_r;
  tile_t next_band_tr0_r;
  tile_t next_band_row0_r;
  tile_t next_band_rows_r;
  tile_t next_band_ntr;
  tile_t store_row0_r;
  logic [DIM_W-1:0] store_rows_r;
  tile_t store_row0_nxt;
  tile_t store_h;
  logic [DIM_W-1:0] store_rows_full;
  tile_t batch_row0_r;

  // Addresses of the next weight group, in halves
  localparam int unsigned ADDR_LO_W = AXI_AW / 2;
  localparam int unsigned ADDR_HI_W = AXI_AW - ADDR_LO_W;
  localparam int unsigned GROUP_ADDRS = 4;
  addr_t [GROUP_ADDRS-1:0] group_addr;
  addr_t [GROUP_ADDRS-1:0] group_step;
  logic [GROUP_ADDRS-1:0][ADDR_LO_W:0] next_addr_lo_r;
  logic [GROUP_ADDRS-1:0][ADDR_HI_W-1:0] next_addr_hi_r;
  addr_t next_wgt_addr;
  addr_t next_par_addr;
  addr_t next_in_addr;
  addr_t next_res_addr;

  // Batch
  tile_t bt_tr_r;
  tile_t bt_tc_r;
  cnt_t bt_nrows_r;
  cnt_t bt_ncols_r;
  cnt_t bt_tiles_r;
  logic bt_first_r;
  logic bt_last_r;

  // Output block inside the batch
  blk_t ob_r;
  blk_t ob_off_r;
  logic [WBUF_AW-2:0] wgt_word_r;
  logic [6:0] par_word_r;
  spad_addr_t dw_plane_r;
  addr_t ob_wgt_addr_r;
  addr_t ob_par_addr_r;
  logic par_half_r;

  // Load band, one ahead in the resident order
  logic ld_next_r;
  logic ld_prime_r;
  blk_t ld_nob_r;

  // Chunk (streaming order)
  blk_t ib0_r;
  blk_t nib_r;
  blk_t big_left_r;
  logic chunk_half_r;
  logic chunk_first_r;
  addr_t chunk_wgt_addr_r;
  addr_t chunk_in_addr_r;
  addr_t chunk_wgt_step;
  addr_t chunk_in_step;
  addr_t chunk_wgt_addr_nxt;
  addr_t chunk_in_addr_nxt;
  addr_t grp_out_addr_nxt;
  spad_addr_t chunk_plane_r;
  logic chunk_small;
  logic chunk_small_r;
  addr_t chunk_wgt_small_r;
  addr_t chunk_in_small_r;
  spad_addr_t chunk_plane_small_r;
  blk_t nib_nxt;
  blk_t chunk_step;
  blk_t chunk_next;
  blk_t chunk_left;

  logic [2:0] th_log;
  logic stop_now;
  logic strip_next;
  logic seg_mode;
  cnt_t seg_cols;
  tile_t tr_left;
  tile_t tc_left;
  cnt_t rows_step;
  cnt_t nrows_next;
  cnt_t ncols_next;
  logic last_band;
  logic last_strip;
  logic last_group;
  logic last_group_r;
  logic last_ob_group;
  logic last_ob_layer;
  logic last_chunk;
  blk_t nob_next;
  logic ld_group_start;
  logic ld_more;
  blk_t ld_nob;

  assign th_log = 3'(tile_h_log(cfg_r.mode));

  // Group, block and chunk limits
  assign nob_next = ((cfg_r.ob - ob0_r) < BLK_W'(cfg_r.blocks)) ? (cfg_r.ob - ob0_r) :
      BLK_W'(cfg_r.blocks);
  assign last_group = last_group_r;
  assign last_ob_group = (ob_off_r + BLK_W'(1) == nob_r);
  assign last_ob_layer = (ob_r + BLK_W'(1) == cfg_r.ob);
  assign last_chunk = (ib0_r + nib_r == cfg_r.ib);
  assign chunk_small = chunk_small_r;

  // Step the chunk and output group addresses by carry select. A small chunk
  // steps by the strides less one block, taken from registers to keep the
  // shift and subtract off these adds.
  assign chunk_wgt_step = chunk_small ? chunk_wgt_small_r : addr_t'(cfg_r.chunk_wgt_bytes);
  assign chunk_in_step = chunk_small ? chunk_in_small_r : cfg_r.chunk_in_stride;

  pnp_csel_add #(
      .WIDTH(AXI_AW),
      .LOW_W(ADDR_LO_W)
  ) u_chunk_wgt_add (
      .i_clk(i_clk),
      .i_a  (chunk_wgt_addr_r),
      .i_b  (chunk_wgt_step),
      .o_sum(chunk_wgt_addr_nxt)
  );

  pnp_csel_add #(
      .WIDTH(AXI_AW),
      .LOW_W(ADDR_LO_W)
  ) u_chunk_in_add (
      .i_clk(i_clk),
      .i_a  (chunk_in_addr_r),
      .i_b  (chunk_in_step),
      .o_sum(chunk_in_addr_nxt)
  );

  pnp_csel_add #(
      .WIDTH(AXI_AW),
      .LOW_W(ADDR_LO_W)
  ) u_grp_out_add (
      .i_clk(i_clk),
      .i_a  (grp_out_addr_r),
      .i_b  (cfg_r.group_out_stride),
      .o_sum(grp_out_addr_nxt)
  );

  // Size of the next chunk. Sparse chunks hold whole pairs, so the last one has
  // one block fewer when IB is odd.
  assign chunk_step = cfg_r.sparse ? BLK_W'(2) : BLK_W'(1);
  assign chunk_next = (big_left_r > BLK_W'(1)) ? cfg_r.chunk_max : cfg_r.chunk_max - chunk_step;
  assign chunk_left = cfg_r.ib - ib0_r - nib_r;
  assign nib_nxt = (cfg_r.sparse && (chunk_next > chunk_left)) ? chunk_left : chunk_next;

  // Size the band. The band is the last when no more than BAND_ROWS tile rows are
  // left, which is the same as band_tr0_r + band_ntr_r reaching TR.
  assign band_left = cfg_r.tr - band_tr0_r;
  assign band_ntr_nxt = (band_left < TILE_W'(cfg_r.band_rows)) ? band_left :
      TILE_W'(cfg_r.band_rows);
  assign last_band_nxt = !(TILE_W'(cfg_r.band_rows) < band_left);
  assign last_band = last_band_r;

  // Size the next band, one cycle after its first row
  assign next_band_ntr = ((cfg_r.tr - next_band_tr0_r) < TILE_W'(cfg_r.band_rows)) ?
      (cfg_r.tr - next_band_tr0_r) : TILE_W'(cfg_r.band_rows);

  // Step the group addresses. The add is split over two cycles, with the carry
  // of the low half registered, and its result is read three cycles or more
  // after a group starts.
  assign group_addr = {grp_res_addr_r, grp_in_addr_r, grp_par_addr_r, grp_wgt_addr_r};
  assign group_step = {
    cfg_r.group_res_stride,
    cfg_r.group_in_stride,
    addr_t'(cfg_r.blocks) * addr_t'(LANES * 16),
    addr_t'(cfg_r.group_wgt_bytes)
  };
  assign next_wgt_addr = {next_addr_hi_r[0], next_addr_lo_r[0][ADDR_LO_W-1:0]};
  assign next_par_addr = {next_addr_hi_r[1], next_addr_lo_r[1][ADDR_LO_W-1:0]};
  assign next_in_addr = {next_addr_hi_r[2], next_addr_lo_r[2][ADDR_LO_W-1:0]};
  assign next_res_addr = {next_addr_hi_r[3], next_addr_lo_r[3][ADDR_LO_W-1:0]};

  // Clip the store rows to the image
  assign store_row0_nxt = cfg_r.pooled ? band_row0_r >> 1 : band_row0_r;
  assign store_h = cfg_r.pooled ? cfg_r.out_h >> 1 : cfg_r.out_h;
  assign store_rows_full = cfg_r.pooled ? DIM_W'(band_rows_r >> 1) : DIM_W'(band_rows_r);

  // Column strips
  pnp_seq_strip u_strip (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_cfg(cfg_r),
      .i_first((state_r == T_IDLE) && i_start),
      .i_next(strip_next),
      .i_step(state_r == T_STRIP),
      .o_done(strip_done),
      .o_tc0(strip_tc0),
      .o_ntc(strip_ntc),
      .o_rows(strip_rows),
      .o_last(last_strip),
      .o_next_tc0(next_tc0),
      .o_next_ntc(next_ntc),
      .o_in_x0(in_x0),
      .o_in_cols(in_cols),
      .o_next_in_x0(next_in_x0),
      .o_next_in_cols(next_in_cols),
      .o_store_col0(store_col0),
      .o_store_cols(store_cols)
  );

  // Choose rows or row segments
  assign seg_mode = (strip_rows == 0);
  assign seg_cols = cfg_r.pool_pairs ? CNT_W'(SEG_POOL) :
      ((cfg_r.mode == MODE_WINO4) ? CNT_W'(SEG_WINO4) : CNT_W'(BATCH_MAX));
  assign rows_step = cfg_r.pool_pairs ? CNT_W'(2) : CNT_W'(1);
  assign tr_left = band_ntr_r - bt_tr_r;
  assign tc_left = strip_ntc - bt_tc_r;
  always_comb begin
    if (seg_mode) begin
      nrows_next = rows_step;
      ncols_next = (tc_left < TILE_W'(seg_cols)) ? CNT_W'(tc_left) : seg_cols;
    end else begin
      nrows_next = (tr_left < (TILE_W'(strip_rows) << (cfg_r.pool_pairs ? 1 : 0))) ?
          CNT_W'(tr_left) : CNT_W'(strip_rows << (cfg_r.pool_pairs ? 1 : 0));
      ncols_next = CNT_W'(strip_ntc);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      state_r <= T_IDLE;
      cfg_r <= '0;
      desc_r <= '0;
      tag_r <= '0;
      serial_r <= '0;
      ob0_r <= '0;
      nob_r <= '0;
      grp_words_r <= '0;
      grp_half_r <= 1'b0;
      grp_wgt_addr_r <= '0;
      grp_par_addr_r <= '0;
      grp_in_addr_r <= '0;
      grp_res_addr_r <= '0;
      grp_out_addr_r <= '0;
      band_tr0_r <= '0;
      band_ntr_r <= '0;
      band_half_r <= 1'b0;
      band_first_r <= 1'b0;
      last_band_r <= 1'b0;
      last_group_r <= 1'b0;
      band_row0_r <= '0;
      band_rows_r <= '0;
      next_band_tr0_r <= '0;
      next_band_row0_r <= '0;
      next_band_rows_r <= '0;
      store_row0_r <= '0;
      store_rows_r <= '0;
      batch_row0_r <= '0;
      next_addr_lo_r <= '0;
      next_addr_hi_r <= '0;
      bt_tr_r <= '0;
      bt_tc_r <= '0;
      bt_nrows_r <= '0;
      bt_ncols_r <= '0;
      bt_tiles_r <= '0;
      bt_first_r <= 1'b0;
      bt_last_r <= 1'b0;
      ob_r <= '0;
      ob_off_r <= '0;
      wgt_word_r <= '0;
      par_word_r <= '0;
      dw_plane_r <= '0;
      ob_wgt_addr_r <= '0;
      ob_par_addr_r <= '0;
      par_half_r <= 1'b0;
      ib0_r <= '0;
      nib_r <= '0;
      chunk_small_r <= 1'b0;
      big_left_r <= '0;
      chunk_plane_r <= '0;
      chunk_half_r <= 1'b0;
      chunk_first_r <= 1'b0;
      chunk_wgt_addr_r <= '0;
      chunk_in_addr_r <= '0;
      ld_next_r <= 1'b0;
      ld_prime_r <= 1'b0;
      ld_nob_r <= '0;
    end else begin
      unique case (state_r)
        T_IDLE: begin
          if (i_start) begin
            cfg_r <= i_cfg;
            desc_r <= i_desc;
            tag_r <= i_tag;
            ob0_r <= '0;
            grp_half_r <= 1'b0;
            grp_wgt_addr_r <= i_desc.wgt_addr;
            grp_par_addr_r <= i_desc.par_addr;
            grp_in_addr_r <= i_desc.in_addr;
            grp_res_addr_r <= i_desc.res_addr;
            grp_out_addr_r <= i_desc.out_addr;
            band_tr0_r <= '0;
            band_half_r <= 1'b0;
            par_half_r <= 1'b0;
            chunk_half_r <= 1'b0;
            ld_next_r <= 1'b0;
            ld_prime_r <= 1'b1;
            state_r <= T_STRIP;
          end
        end

        // Start a column strip
        T_STRIP: begin
          if (strip_done) state_r <= cfg_r.stream ? T_BAND : T_GROUP;
        end

        // Start a weight group
        T_GROUP: begin
          nob_r <= nob_next;
          band_tr0_r <= '0;
          band_first_r <= 1'b1;
          state_r <= T_BAND;
        end

        // Load resident bands ahead
        T_LSTART: begin
          ld_nob_r <= ld_nob;
          if (!ld_more) begin
            state_r <= T_BATCH;
          end else begin
            state_r <= ld_group_start ? T_LGROUP : T_IN;
          end
        end

        T_LGROUP: begin
          grp_words_r <= 14'(ld_nob_r * 16'(cfg_r.group_pair_words));
          state_r <= T_WGT;
        end

        T_WGT: begin
          if (i_load_ready) state_r <= T_PAR;
        end

        T_PAR: begin
          if (i_load_ready) state_r <= T_IN;
        end

        // Start a band
        T_BAND: begin
          band_ntr_r <= band_ntr_nxt;
          last_band_r <= last_band_nxt;
          band_row0_r <= tile_px(cfg_r.wino_s2, th_log, band_tr0_r);
          band_rows_r <= tile_px(cfg_r.wino_s2, th_log, band_ntr_nxt);
          next_band_tr0_r <= last_band_nxt ? '0 : band_tr0_r + TILE_W'(cfg_r.band_rows);
          bt_tr_r <= '0;
          bt_tc_r <= '0;
          bt_first_r <= 1'b1;
          if (cfg_r.stream && cfg_r.keep) begin
            state_r <= T_IN;
          end else if (cfg_r.stream) begin
            state_r <= cfg_r.res_en ? T_RES : T_BATCH;
          end else begin
            ld_next_r <= !ld_prime_r;
            state_r   <= T_LSTART;
          end
        end

        T_IN: begin
          if (i_load_ready) begin
            if (cfg_r.res_en) begin
              state_r <= T_RES;
            end else if (cfg_r.stream) begin
              state_r <= T_BATCH;
            end else begin
              ld_prime_r <= 1'b0;
              ld_next_r <= 1'b1;
              state_r <= ld_prime_r ? T_LSTART : T_BATCH;
            end
          end
        end

        T_RES: begin
          if (i_load_ready) begin
            if (cfg_r.stream) begin
              state_r <= T_BATCH;
            end else begin
              ld_prime_r <= 1'b0;
              ld_next_r <= 1'b1;
              state_r <= ld_prime_r ? T_LSTART : T_BATCH;
            end
          end
        end

        // Shape the next batch
        T_BATCH: begin
          bt_nrows_r <= nrows_next;
          bt_ncols_r <= ncols_next;
          bt_tiles_r <= CNT_W'(nrows_next * ncols_next);
          bt_last_r <= seg_mode ?
              ((TILE_W'(ncols_next) == tc_left) && (TILE_W'(rows_step) == tr_left)) :
              (TILE_W'(nrows_next) == tr_left);
          ob_r <= cfg_r.stream ? '0 : ob0_r;
          ob_off_r <= '0;
          wgt_word_r <= '0;
          par_word_r <= '0;
          dw_plane_r <= desc_r.in_base[band_half_r];
          ob_wgt_addr_r <= desc_r.wgt_addr;
          ob_par_addr_r <= desc_r.par_addr;
          state_r <= cfg_r.stream ? T_SPAR : T_TASK;
        end

        // Issue resident compute tasks
        T_TASK: begin
          if (i_task_ready) begin
            serial_r <= serial_r + 1'b1;
            ob_r <= ob_r + 1'b1;
            ob_off_r <= ob_off_r + 1'b1;
            wgt_word_r <= wgt_word_r + (WBUF_AW - 1)'(cfg_r.group_pair_words);
            par_word_r <= par_word_r + 7'(PAR_WORDS);
            dw_plane_r <= dw_plane_r + desc_r.in_pp;
            if (last_ob_group) begin
              bt_first_r <= 1'b0;
              if (bt_last_r) begin
                state_r <= T_STORE;
              end else begin
                state_r <= T_BATCH;
                if (seg_mode && (bt_tc_r + TILE_W'(bt_ncols_r) != strip_ntc)) begin
                  bt_tc_r <= bt_tc_r + TILE_W'(bt_ncols_r);
                end else begin
                  bt_tc_r <= '0;
                  bt_tr_r <= bt_tr_r + TILE_W'(bt_nrows_r);
                end
              end
            end
          end
        end

        // Load streaming parameters
        T_SPAR: begin
          if (i_load_ready) begin
            ib0_r <= '0;
            nib_r <= cfg_r.chunk_max;
            chunk_small_r <= 1'b0;
            chunk_wgt_small_r <= addr_t'(cfg_r.chunk_wgt_bytes) - (addr_t'(cfg_r.pair_words) << 5);
            chunk_in_small_r <= cfg_r.chunk_in_stride -
                (addr_t'(desc_r.in_plane_pitch) << cfg_r.sparse);
            chunk_plane_small_r <= cfg_r.chunk_plane_stride - (desc_r.in_pp << cfg_r.sparse);
            big_left_r <= cfg_r.chunk_big;
            chunk_first_r <= 1'b1;
            chunk_wgt_addr_r <= ob_wgt_addr_r;
            chunk_in_addr_r <= desc_r.in_addr;
            chunk_plane_r <= desc_r.in_base[band_half_r];
            state_r <= T_SWGT;
          end
        end

        // A kept input was loaded with the band, so a chunk loads only its weights
        T_SWGT: begin
          if (i_load_ready) state_r <= cfg_r.keep ? T_STASK : T_SIN;
        end

        T_SIN: begin
          if (i_load_ready) state_r <= T_STASK;
        end

        T_STASK: begin
          if (i_task_ready) begin
            chunk_half_r  <= !chunk_half_r;
            chunk_first_r <= 1'b0;
            if (!last_chunk) begin
              // Step to the next chunk
              // Large chunks come first and hold one block more than the others.
              ib0_r <= ib0_r + nib_r;
              // Register whether the next chunk is small, so that the address
              // steps below do not wait on a compare of its size
              nib_r <= nib_nxt;
              chunk_small_r <= (nib_nxt != cfg_r.chunk_max);
              if (big_left_r != 0) big_left_r <= big_left_r - BLK_W'(1);
              chunk_wgt_addr_r <= chunk_wgt_addr_nxt;
              chunk_in_addr_r <= chunk_in_addr_nxt;
              chunk_plane_r <= chunk_plane_r +
                  (chunk_small ? chunk_plane_small_r : cfg_r.chunk_plane_stride);
              state_r <= T_SWGT;
            end else begin
              serial_r <= serial_r + 1'b1;
              par_half_r <= !par_half_r;
              ob_r <= ob_r + 1'b1;
              ob_wgt_addr_r <= ob_wgt_addr_r + addr_t'(cfg_r.ob_wgt_bytes);
              ob_par_addr_r <= ob_par_addr_r + addr_t'(LANES * 16);
              if (!last_ob_layer) begin
                state_r <= T_SPAR;
              end else begin
                bt_first_r <= 1'b0;
                if (bt_last_r) begin
                  state_r <= T_STORE;
                end else begin
                  state_r <= T_BATCH;
                  if (seg_mode && (bt_tc_r + TILE_W'(bt_ncols_r) != strip_ntc)) begin
                    bt_tc_r <= bt_tc_r + TILE_W'(bt_ncols_r);
                  end else begin
                    bt_tc_r <= '0;
                    bt_tr_r <= bt_tr_r + TILE_W'(bt_nrows_r);
                  end
                end
              end
            end
          end
        end

        // Store the band
        T_STORE: begin
          if (i_store_ready) begin
            band_half_r  <= !band_half_r;
            band_first_r <= 1'b0;
            band_tr0_r   <= band_tr0_r + band_ntr_r;
            if (!last_band) begin
              state_r <= T_BAND;
            end else if ((cfg_r.stream || last_group) && last_strip) begin
              state_r <= T_IDLE;
            end else if (cfg_r.stream || last_group) begin
              band_tr0_r <= '0;
              if (!cfg_r.stream) begin
                ob0_r <= '0;
                grp_half_r <= !grp_half_r;
                grp_wgt_addr_r <= desc_r.wgt_addr;
                grp_par_addr_r <= desc_r.par_addr;
                grp_in_addr_r <= desc_r.in_addr;
                grp_res_addr_r <= desc_r.res_addr;
                grp_out_addr_r <= desc_r.out_addr;
              end
              state_r <= T_STRIP;
            end else begin
              ob0_r <= ob0_r + nob_r;
              grp_half_r <= !grp_half_r;
              grp_wgt_addr_r <= next_wgt_addr;
              grp_par_addr_r <= next_par_addr;
              grp_in_addr_r <= next_in_addr;
              grp_res_addr_r <= next_res_addr;
              grp_out_addr_r <= grp_out_addr_nxt;
              state_r <= T_GROUP;
            end
          end
        end

        default: state_r <= T_IDLE;
      endcase

      // Follow the band, batch and group registers. Nothing reads these before
      // they settle (checked below).
      next_band_row0_r <= tile_px(cfg_r.wino_s2, th_log, next_band_tr0_r);
      next_band_rows_r <= tile_px(cfg_r.wino_s2, th_log, next_band_ntr);
      last_group_r <= (ob0_r + nob_r == cfg_r.ob);
      store_row0_r <= store_row0_nxt;
      store_rows_r <= (DIM_W'(store_h - store_row0_nxt) < store_rows_full) ?
          DIM_W'(store_h - store_row0_nxt) : store_rows_full;
      batch_row0_r <= band_row0_r + tile_px(cfg_r.wino_s2, th_log, bt_tr_r);
      for (int i = 0; i < GROUP_ADDRS; i++) begin
        next_addr_lo_r[i] <= {1'b0, group_addr[i][ADDR_LO_W-1:0]} +
            {1'b0, group_step[i][ADDR_LO_W-1:0]};
        next_addr_hi_r[i] <= group_addr[i][AXI_AW-1:ADDR_LO_W] +
            group_step[i][AXI_AW-1:ADDR_LO_W] + ADDR_HI_W'(next_addr_lo_r[i][ADDR_LO_W]);
      end
      if (stop_now) state_r <= T_IDLE;
    end
  end

  // Advance the strip
  assign strip_next = (state_r == T_STORE) && i_store_ready && last_band &&
      (cfg_r.stream || last_group) && !last_strip;

  // A dropped layer stops at once, except to finish an accumulation the sequencer has begun
  assign stop_now = i_stop && (state_r != T_IDLE) &&
      !(i_open && (i_open_serial == serial_r) && (state_r inside {T_SWGT, T_SIN, T_STASK}));

  assign o_busy = (state_r != T_IDLE);

  // Load, store and task payloads
  pnp_seq_payload u_payload (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_state(state_r),
      .i_cfg(cfg_r),
      .i_desc(desc_r),
      .i_tag(tag_r),
      .i_serial(serial_r),
      .i_last_strip(last_strip),
      .i_last_group(last_group),
      .i_last_band(last_band),
      .i_last_chunk(last_chunk),
      .i_last_ob_group(last_ob_group),
      .i_last_ob_layer(last_ob_layer),
      .i_strip_tc0(strip_tc0),
      .i_strip_ntc(strip_ntc),
      .i_next_tc0(next_tc0),
      .i_next_ntc(next_ntc),
      .i_in_x0(in_x0),
      .i_in_cols(in_cols),
      .i_next_in_x0(next_in_x0),
      .i_next_in_cols(next_in_cols),
      .i_store_col0(store_col0),
      .i_store_cols(store_cols),
      .i_ob0(ob0_r),
      .i_nob(nob_r),
      .i_grp_words(grp_words_r),
      .i_grp_half(grp_half_r),
      .i_grp_wgt_addr(grp_wgt_addr_r),
      .i_grp_par_addr(grp_par_addr_r),
      .i_grp_in_addr(grp_in_addr_r),
      .i_grp_res_addr(grp_res_addr_r),
      .i_grp_out_addr(grp_out_addr_r),
      .i_next_wgt_addr(next_wgt_addr),
      .i_next_par_addr(next_par_addr),
      .i_next_in_addr(next_in_addr),
      .i_next_res_addr(next_res_addr),
      .i_band_row0(band_row0_r),
      .i_band_rows(band_rows_r),
      .i_next_band_row0(next_band_row0_r),
      .i_next_band_rows(next_band_rows_r),
      .i_store_row0(store_row0_r),
      .i_store_rows(store_rows_r),
      .i_band_half(band_half_r),
      .i_band_first(band_first_r),
      .i_bt_tr(bt_tr_r),
      .i_bt_tc(bt_tc_r),
      .i_bt_nrows(bt_nrows_r),
      .i_bt_ncols(bt_ncols_r),
      .i_bt_tiles(bt_tiles_r),
      .i_bt_first(bt_first_r),
      .i_bt_last(bt_last_r),
      .i_batch_row0(batch_row0_r),
      .i_ob(ob_r),
      .i_ob_off(ob_off_r),
      .i_wgt_word(wgt_word_r),
      .i_par_word(par_word_r),
      .i_dw_plane(dw_plane_r),
      .i_ob_par_addr(ob_par_addr_r),
      .i_par_half(par_half_r),
      .i_ld_next(ld_next_r),
      .i_ld_nob_held(ld_nob_r),
      .i_ib0(ib0_r),
      .i_nib(nib_r),
      .i_chunk_half(chunk_half_r),
      .i_chunk_first(chunk_first_r),
      .i_chunk_wgt_addr(chunk_wgt_addr_r),
      .i_chunk_in_addr(chunk_in_addr_r),
      .i_chunk_plane(chunk_plane_r),
      .o_ld_nob(ld_nob),
      .o_ld_more(ld_more),
      .o_ld_group_start(ld_group_start),
      .o_load(o_load),
      .o_store(o_store),
      .o_task(o_task)
  );

  assign o_load_valid  = state_r inside {T_WGT, T_PAR, T_IN, T_RES, T_SPAR, T_SWGT, T_SIN};
  assign o_store_valid = (state_r == T_STORE);
  assign o_task_valid  = state_r inside {T_TASK, T_STASK};

`ifndef SYNTHESIS
  // Check queue handshakes
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear || i_stop)
                   o_load_valid && !i_load_ready |=> o_load_valid && $stable(
      o_load
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear || i_stop)
                   o_store_valid && !i_store_ready |=> o_store_valid && $stable(
      o_store
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear || i_stop)
                   o_task_valid && !i_task_ready |=> o_task_valid && $stable(
      o_task
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_task_valid |-> o_task.tiles != 0);

  // Check depthwise never streams
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_busy && cfg_r.stream |-> cfg_r.mode != MODE_DW);

  // Check KEEP only streams
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy && cfg_r.keep |-> cfg_r.stream);

  // Check the registered small-chunk flag and strides wherever a chunk steps
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == T_STASK |-> chunk_small_r == (nib_r != cfg_r.chunk_max));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == T_STASK |->
                   chunk_wgt_small_r == addr_t'(cfg_r.chunk_wgt_bytes) -
                   (addr_t'(cfg_r.pair_words) << 5) &&
                   chunk_in_small_r == cfg_r.chunk_in_stride -
                   (addr_t'(desc_r.in_plane_pitch) << cfg_r.sparse) &&
                   chunk_plane_small_r == spad_addr_t'(cfg_r.chunk_plane_stride -
                   (desc_r.in_pp << cfg_r.sparse)));

  // Reference values of the kept registers
  logic ref_last_band;
  tile_t ref_ld_tr0;
  tile_t ref_ld_ntr;
  tile_t ref_band_row0;
  tile_t ref_band_rows;
  tile_t ref_store_row0;
  logic [DIM_W-1:0] ref_store_rows_full;
  logic [DIM_W-1:0] ref_store_rows;

  assign ref_last_band = (band_tr0_r + band_ntr_r == cfg_r.tr);
  assign ref_ld_tr0 = (ld_next_r && !ref_last_band) ? band_tr0_r + band_ntr_r :
      (ld_next_r ? '0 : band_tr0_r);
  assign ref_ld_ntr = !ld_next_r ? band_ntr_r : (((cfg_r.tr - ref_ld_tr0) < TILE_W'(cfg_r.band_rows)) ?
      (cfg_r.tr - ref_ld_tr0) : TILE_W'(cfg_r.band_rows));
  assign ref_band_row0 = tile_px(cfg_r.wino_s2, th_log, band_tr0_r);
  assign ref_band_rows = tile_px(cfg_r.wino_s2, th_log, band_ntr_r);
  assign ref_store_row0 = cfg_r.pooled ? ref_band_row0 >> 1 : ref_band_row0;
  assign ref_store_rows_full = cfg_r.pooled ? DIM_W'(ref_band_rows >> 1) : DIM_W'(ref_band_rows);
  assign ref_store_rows = (DIM_W'(store_h - ref_store_row0) < ref_store_rows_full) ?
      DIM_W'(store_h - ref_store_row0) : ref_store_rows_full;

  // Check the band flag from the band's start to its store
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(state_r inside {T_IDLE, T_STRIP, T_GROUP, T_BAND}) |->
                   last_band_r == ref_last_band);

  // Check the group flag from the first band's start
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(state_r inside {T_IDLE, T_STRIP, T_GROUP, T_BAND}) |->
                   last_group_r == (ob0_r + nob_r == cfg_r.ob));

  // Check the rows of every band load
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r inside {T_IN, T_RES}) |->
                   ((ld_next_r ? next_band_row0_r : band_row0_r) ==
                    tile_px(
      cfg_r.wino_s2, th_log, ref_ld_tr0
  )) && ((ld_next_r ? next_band_rows_r : band_rows_r) == tile_px(
      cfg_r.wino_s2, th_log, ref_ld_ntr
  )));

  // Check the rows of every store and chunk load
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r == T_STORE) |->
                   (store_row0_r == ref_store_row0) && (store_rows_r == ref_store_rows));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r == T_SIN) |->
                   batch_row0_r == tile_px(
      cfg_r.wino_s2, th_log, band_tr0_r + bt_tr_r
  ));

  // Check the next group's addresses wherever they are read
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r inside {T_WGT, T_PAR, T_IN, T_RES, T_STORE}) |->
                   (next_wgt_addr == grp_wgt_addr_r + addr_t'(cfg_r.group_wgt_bytes)) &&
                   (next_par_addr == grp_par_addr_r + addr_t'(cfg_r.blocks) * addr_t'(LANES * 16)) &&
                   (next_in_addr == grp_in_addr_r + cfg_r.group_in_stride) &&
                   (next_res_addr == grp_res_addr_r + cfg_r.group_res_stride));

  // Check the carry-select address steps against the sums as written
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {
        chunk_small,
        chunk_wgt_small_r,
        chunk_in_small_r,
        chunk_wgt_addr_r,
        chunk_in_addr_r,
        grp_out_addr_r,
        cfg_r
      }
  ) |-> chunk_wgt_addr_nxt == chunk_wgt_addr_r +
      (chunk_small ? chunk_wgt_small_r : addr_t'(cfg_r.chunk_wgt_bytes)) && chunk_in_addr_nxt ==
      chunk_in_addr_r + (chunk_small ? chunk_in_small_r : cfg_r.chunk_in_stride) &&
      grp_out_addr_nxt == grp_out_addr_r + cfg_r.group_out_stride);

  // Check the parameter address of each streaming output block
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r == T_SPAR) |->
                   ob_par_addr_r == desc_r.par_addr + (addr_t'(ob_r) << 7));
`endif

endmodule
