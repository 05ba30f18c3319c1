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
  localparam int unsigned PAR_WORDS = LANES * 16 / (PBUF_WW / 8);

  typedef enum logic [4:0] {
    T_IDLE,
    T_STRIP,
    T_GROUP,
    T_LSTART,
    T_LGROUP,
    T_WGT,
    T_PAR,
    T_BAND,
    T_IN,
    T_RES,
    T_BATCH,
    T_TASK,
    T_SPAR,
    T_SWGT,
    T_SIN,
    T_STASK,
    T_STORE
  } tiler_state_e;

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

  // Column strip and the next one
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
  addr_t ob_in_addr_r;
  logic par_half_r;

  // Band whose loads go out: the task band, or in the resident order the one after it
  logic ld_next_r;
  logic ld_prime_r;
  blk_t ld_nob_r;

  // Chunk (streaming order)
  blk_t ib0_r;
  blk_t nib_r;
  logic chunk_half_r;
  logic chunk_first_r;
  addr_t chunk_wgt_addr_r;
  addr_t chunk_in_addr_r;

  logic [2:0] tw_log;
  logic [1:0] th_log;
  logic k3;
  logic [DIM_W-1:0] k_size;
  logic is_dw;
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
  logic last_ob_group;
  logic last_ob_layer;
  logic last_chunk;
  blk_t nob_next;
  tile_t band_row0;
  tile_t bt_row0;
  logic [DIM_W-1:0] store_rows_full;
  tile_t store_row0;
  tile_t store_h;
  tile_t store_w;
  logic [DIM_W-1:0] store_rows;
  logic ld_new_group;
  logic ld_group_start;
  logic ld_more;
  tile_t ld_tr0;
  tile_t ld_ntr;
  tile_t ld_row0;
  logic ld_half;
  logic ld_grp_half;
  blk_t ld_ob0;
  blk_t ld_nob;
  addr_t ld_wgt_addr;
  addr_t ld_par_addr;
  addr_t ld_in_addr;
  addr_t ld_res_addr;
  logic ld_new_strip;
  tile_t ld_strip_tc0;
  tile_t ld_strip_ntc;

  assign is_dw = (cfg_r.mode == MODE_DW);
  assign k3 = cfg_r.mode inside {MODE_DIRECT, MODE_WINO2, MODE_WINO4, MODE_DW};
  assign k_size = k3 ? DIM_W'(3) : DIM_W'(1);
  assign tw_log = (cfg_r.mode == MODE_WINO2) ? 3'd1 : ((cfg_r.mode == MODE_WINO4) ? 3'd2 : 3'd4);
  assign th_log = (cfg_r.mode == MODE_WINO2) ? 2'd1 : ((cfg_r.mode == MODE_WINO4) ? 2'd2 : 2'd0);

  // Group, block and chunk limits
  assign nob_next = ((cfg_r.ob - ob0_r) < BLK_W'(cfg_r.blocks)) ? (cfg_r.ob - ob0_r) :
      BLK_W'(cfg_r.blocks);
  assign last_group = (ob0_r + nob_r == cfg_r.ob);
  assign last_ob_group = (ob_off_r + BLK_W'(1) == nob_r);
  assign last_ob_layer = (ob_r + BLK_W'(1) == cfg_r.ob);
  assign last_chunk = is_dw || (ib0_r + nib_r == cfg_r.ib);
  assign last_band = (band_tr0_r + band_ntr_r == cfg_r.tr);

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

  // Batch shape: whole rows (or row pairs) when they fit, else row segments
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

  // Output rows of the band and of the batch
  assign band_row0 = band_tr0_r << th_log;
  assign bt_row0 = band_row0 + (bt_tr_r << th_log);
  assign store_row0 = cfg_r.pooled ? band_row0 >> 1 : band_row0;
  assign store_h = cfg_r.pooled ? cfg_r.out_h >> 1 : cfg_r.out_h;
  assign store_w = cfg_r.pooled ? cfg_r.out_w >> 1 : cfg_r.out_w;
  assign store_rows_full = cfg_r.pooled ? (DIM_W'(band_ntr_r) << th_log) >> 1 :
      DIM_W'(band_ntr_r << th_log);
  assign store_rows = (DIM_W'(store_h - store_row0) < store_rows_full) ?
      DIM_W'(store_h - store_row0) : store_rows_full;

  // Load one band ahead of the tasks, so that a band's input arrives while the
  // band before it computes. The load of band b + 1 is emitted after the tasks of
  // band b - 1, the last users of its slot, which keeps the queues free of deadlock.
  assign ld_new_group = ld_next_r && last_band;
  assign ld_new_strip = ld_new_group && last_group;
  assign ld_group_start = ld_next_r ? last_band : band_first_r;
  assign ld_more = !ld_next_r || !(last_band && last_group && last_strip);
  assign ld_strip_tc0 = ld_new_strip ? next_tc0 : strip_tc0;
  assign ld_strip_ntc = ld_new_strip ? next_ntc : strip_ntc;
  assign ld_tr0 = (ld_next_r && !last_band) ? band_tr0_r + band_ntr_r :
      (ld_next_r ? '0 : band_tr0_r);
  assign ld_ntr = !ld_next_r ? band_ntr_r : (((cfg_r.tr - ld_tr0) < TILE_W'(cfg_r.band_rows)) ?
      (cfg_r.tr - ld_tr0) : TILE_W'(cfg_r.band_rows));
  assign ld_row0 = ld_tr0 << th_log;
  assign ld_half = band_half_r ^ ld_next_r;
  assign ld_grp_half = grp_half_r ^ ld_new_group;
  assign ld_ob0 = ld_new_strip ? '0 : (ld_new_group ? ob0_r + nob_r : ob0_r);
  assign ld_nob = !ld_new_group ? nob_r : (((cfg_r.ob - ld_ob0) < BLK_W'(cfg_r.blocks)) ?
      (cfg_r.ob - ld_ob0) : BLK_W'(cfg_r.blocks));
  assign ld_wgt_addr = ld_new_strip ? desc_r.wgt_addr :
      grp_wgt_addr_r + (ld_new_group ? addr_t'(cfg_r.group_wgt_bytes) : '0);
  assign ld_par_addr = ld_new_strip ? desc_r.par_addr :
      grp_par_addr_r + (ld_new_group ? addr_t'(cfg_r.blocks) * addr_t'(LANES * 16) : '0);
  assign ld_in_addr = ld_new_strip ? desc_r.in_addr :
      grp_in_addr_r + (ld_new_group ? addr_t'(cfg_r.group_in_stride) : '0);
  assign ld_res_addr = ld_new_strip ? desc_r.res_addr :
      grp_res_addr_r + (ld_new_group ? addr_t'(cfg_r.group_res_stride) : '0);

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
      ob_in_addr_r <= '0;
      par_half_r <= 1'b0;
      ib0_r <= '0;
      nib_r <= '0;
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

        // Resident loads: the first band and the one after it, then one band ahead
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
          band_ntr_r <= ((cfg_r.tr - band_tr0_r) < TILE_W'(cfg_r.band_rows)) ?
              (cfg_r.tr - band_tr0_r) : TILE_W'(cfg_r.band_rows);
          bt_tr_r <= '0;
          bt_tc_r <= '0;
          bt_first_r <= 1'b1;
          if (cfg_r.stream) begin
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
          ob_in_addr_r <= desc_r.in_addr;
          state_r <= cfg_r.stream ? T_SPAR : T_TASK;
        end

        // Resident compute tasks, one per output block of the group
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

        // Streaming order: parameters of one output block
        T_SPAR: begin
          if (i_load_ready) begin
            ib0_r <= is_dw ? ob_r : '0;
            chunk_first_r <= 1'b1;
            chunk_wgt_addr_r <= ob_wgt_addr_r;
            chunk_in_addr_r <= is_dw ? ob_in_addr_r : desc_r.in_addr;
            nib_r <= is_dw ? BLK_W'(1) :
                ((cfg_r.ib < BLK_W'(cfg_r.blocks)) ? cfg_r.ib : BLK_W'(cfg_r.blocks));
            state_r <= T_SWGT;
          end
        end

        T_SWGT: begin
          if (i_load_ready) state_r <= T_SIN;
        end

        T_SIN: begin
          if (i_load_ready) state_r <= T_STASK;
        end

        T_STASK: begin
          if (i_task_ready) begin
            chunk_half_r  <= !chunk_half_r;
            chunk_first_r <= 1'b0;
            if (!last_chunk) begin
              ib0_r <= ib0_r + nib_r;
              nib_r <= ((cfg_r.ib - ib0_r - nib_r) < BLK_W'(cfg_r.blocks)) ?
                  (cfg_r.ib - ib0_r - nib_r) : BLK_W'(cfg_r.blocks);
              chunk_wgt_addr_r <= chunk_wgt_addr_r + addr_t'(cfg_r.chunk_wgt_bytes);
              chunk_in_addr_r <= chunk_in_addr_r + addr_t'(cfg_r.chunk_in_stride);
              state_r <= T_SWGT;
            end else begin
              serial_r <= serial_r + 1'b1;
              par_half_r <= !par_half_r;
              ob_r <= ob_r + 1'b1;
              ob_wgt_addr_r <= ob_wgt_addr_r + addr_t'(cfg_r.ob_wgt_bytes);
              ob_in_addr_r <= ob_in_addr_r + addr_t'(desc_r.in_plane_pitch);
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

        // Store the band, then the next band, group or strip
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
              grp_wgt_addr_r <= grp_wgt_addr_r + addr_t'(cfg_r.group_wgt_bytes);
              grp_par_addr_r <= grp_par_addr_r + addr_t'(cfg_r.blocks) * addr_t'(LANES * 16);
              grp_in_addr_r <= grp_in_addr_r + addr_t'(cfg_r.group_in_stride);
              grp_res_addr_r <= grp_res_addr_r + addr_t'(cfg_r.group_res_stride);
              grp_out_addr_r <= grp_out_addr_r + addr_t'(cfg_r.group_out_stride);
              state_r <= T_GROUP;
            end
          end
        end

        default: state_r <= T_IDLE;
      endcase
      if (stop_now) state_r <= T_IDLE;
    end
  end

  // Next strip after the last band of the last group of a strip
  assign strip_next = (state_r == T_STORE) && i_store_ready && last_band &&
      (cfg_r.stream || last_group) && !last_strip;

  // A dropped layer stops at once, except to finish an accumulation the sequencer has begun
  assign stop_now = i_stop && (state_r != T_IDLE) &&
      !(i_open && (i_open_serial == serial_r) && (state_r inside {T_SWGT, T_SIN, T_STASK}));

  assign o_busy = (state_r != T_IDLE);

  // Load and store payloads
  dma_task_t load;
  dma_task_t store;
  logic [DIM_W-1:0] batch_in_rows;
  logic [DIM_W-1:0] band_in_rows;

  assign band_in_rows  = ((DIM_W'(ld_ntr << th_log) - DIM_W'(1)) << cfg_r.stride2) + k_size;
  assign batch_in_rows = ((DIM_W'(bt_nrows_r) << th_log) - DIM_W'(1) << cfg_r.stride2) + k_size;

  always_comb begin
    load = '0;
    load.desc_idx = cfg_r.desc_idx;
    load.fp16 = cfg_r.fp16;
    load.lane_mask = '1;
    unique case (state_r)
      T_WGT, T_SWGT: begin
        load.kind = TASK_LOAD_WGT;
        load.slot = ((state_r == T_WGT) ? ld_grp_half : chunk_half_r) ? SLOT_WGT1 : SLOT_WGT0;
        load.ext_addr = (state_r == T_WGT) ? ld_wgt_addr : chunk_wgt_addr_r;
        load.lin_words = (state_r == T_WGT) ? grp_words_r : 14'(nib_r * BLK_W'(cfg_r.pair_words));
        load.lin_dst = {((state_r == T_WGT) ? ld_grp_half : chunk_half_r), (WBUF_AW - 1)'(0)};
      end
      T_PAR, T_SPAR: begin
        load.kind = TASK_LOAD_PAR;
        load.slot = ((state_r == T_PAR) ? ld_grp_half : par_half_r) ? SLOT_PAR1 : SLOT_PAR0;
        load.ext_addr = (state_r == T_PAR) ? ld_par_addr : desc_r.par_addr + (addr_t'(ob_r) << 7);
        load.lin_words = (state_r == T_PAR) ? 14'(ld_nob_r * BLK_W'(PAR_WORDS)) : 14'(PAR_WORDS);
        load.lin_dst = WBUF_AW'({((state_r == T_PAR) ? ld_grp_half : par_half_r), 7'd0});
      end
      T_RES: begin
        load.kind = TASK_LOAD_ACT;
        load.slot = ld_half ? SLOT_RES1 : SLOT_RES0;
        load.ext_addr = cfg_r.stream ? desc_r.res_addr : ld_res_addr;
        load.ext_row_pitch = desc_r.res_row_pitch;
        load.ext_plane_pitch = desc_r.res_plane_pitch;
        load.x0 = (DIM_W + 1)'(ld_strip_tc0 << tw_log);
        load.y0 = (DIM_W + 1)'(ld_row0);
        load.img_w = DIM_W'(cfg_r.out_w);
        load.img_h = DIM_W'(cfg_r.out_h);
        load.cols = DIM_W'(ld_strip_ntc) << tw_log;
        load.rows = DIM_W'(ld_ntr << th_log);
        load.planes = 11'(cfg_r.stream ? cfg_r.ob : ld_nob_r);
        load.pad_value = {2{desc_r.post.zp_res}};
        load.sp.base = desc_r.res_base[ld_half];
        load.sp.row_pitch = desc_r.res_rp;
        load.sp.plane_pitch = desc_r.res_pp;
      end
      default: begin
        load.kind = TASK_LOAD_ACT;
        load.spad_ext = cfg_r.src_spad;
        load.ext_row_pitch = desc_r.in_row_pitch;
        load.ext_plane_pitch = desc_r.in_plane_pitch;
        load.x0 = ld_new_strip ? next_in_x0 : in_x0;
        load.img_w = desc_r.in_w;
        load.img_h = desc_r.in_h;
        load.cols = ld_new_strip ? next_in_cols : in_cols;
        load.pad_value = cfg_r.fp16 ? '0 : {2{desc_r.post.zp_in}};
        load.sp.row_pitch = desc_r.in_rp;
        load.sp.plane_pitch = desc_r.in_pp;
        if (state_r == T_SIN) begin
          load.slot = chunk_half_r ? SLOT_IN1 : SLOT_IN0;
          load.ext_addr = chunk_in_addr_r;
          load.y0 = ((DIM_W + 1)'(bt_row0) << cfg_r.stride2) - (cfg_r.pad ? 1 : 0);
          load.rows = batch_in_rows;
          load.planes = 11'(nib_r);
          load.sp.base = desc_r.in_base[chunk_half_r];
        end else begin
          load.slot = ld_half ? SLOT_IN1 : SLOT_IN0;
          load.ext_addr = is_dw ? ld_in_addr : desc_r.in_addr;
          load.y0 = ((DIM_W + 1)'(ld_row0) << cfg_r.stride2) - (cfg_r.pad ? 1 : 0);
          load.rows = band_in_rows;
          load.planes = 11'(is_dw ? ld_nob_r : cfg_r.ib);
          load.sp.base = desc_r.in_base[ld_half];
        end
      end
    endcase
  end

  always_comb begin
    store = '0;
    store.kind = TASK_STORE;
    store.desc_idx = cfg_r.desc_idx;
    store.slot = band_half_r ? SLOT_OUT1 : SLOT_OUT0;
    store.fp16 = cfg_r.fp16;
    store.spad_ext = cfg_r.dst_spad;
    store.desc_last = last_band && (cfg_r.stream || last_group) && last_strip;
    store.ext_addr = cfg_r.stream ? desc_r.out_addr : grp_out_addr_r;
    store.ext_row_pitch = desc_r.out_row_pitch;
    store.ext_plane_pitch = desc_r.out_plane_pitch;
    store.x0 = (DIM_W + 1)'(store_col0);
    store.y0 = (DIM_W + 1)'(store_row0);
    store.img_w = DIM_W'(store_w);
    store.img_h = DIM_W'(store_h);
    store.cols = DIM_W'(store_cols);
    store.rows = store_rows;
    store.planes = 11'(cfg_r.stream ? cfg_r.ob : nob_r);
    store.lane_mask = '1;
    store.sp.base = desc_r.out_base[band_half_r];
    store.sp.row_pitch = desc_r.out_rp;
    store.sp.plane_pitch = desc_r.out_pp;
  end

  assign o_load_valid = state_r inside {T_WGT, T_PAR, T_IN, T_RES, T_SPAR, T_SWGT, T_SIN};
  assign o_load.work = load;
  assign o_load.tag = tag_r;
  assign o_load.serial = serial_r;
  assign o_load.cont = (state_r inside {T_SWGT, T_SIN}) && !chunk_first_r;

  assign o_store_valid = (state_r == T_STORE);
  assign o_store.work = store;
  assign o_store.tag = tag_r;
  assign o_store.serial = serial_r;
  assign o_store.cont = 1'b0;

  // Compute task payload
  ctask_t task_out;

  always_comb begin
    task_out = '0;
    task_out.tag = tag_r;
    task_out.desc_idx = cfg_r.desc_idx;
    task_out.serial = serial_r;
    task_out.tr0 = bt_tr_r;
    task_out.tc0 = bt_tc_r;
    task_out.tile_cols = 11'(strip_ntc);
    task_out.ncols = bt_ncols_r;
    task_out.nrows = bt_nrows_r;
    task_out.tiles = bt_tiles_r;
    task_out.ob = ob_r;
    task_out.res_half = band_half_r;
    task_out.out_half = band_half_r;
    if (state_r == T_STASK) begin
      task_out.in_row0 = '0;
      task_out.in_plane = desc_r.in_base[chunk_half_r];
      task_out.ib0 = ib0_r;
      task_out.nib = nib_r;
      task_out.wgt_word = '0;
      task_out.out_plane = 11'(ob_r);
      task_out.par_word = '0;
      task_out.in_half = chunk_half_r;
      task_out.wgt_half = chunk_half_r;
      task_out.par_half = par_half_r;
      task_out.in_first = 1'b1;
      task_out.in_last = 1'b1;
      task_out.wgt_first = 1'b1;
      task_out.wgt_last = 1'b1;
      task_out.res_first = cfg_r.res_en && bt_first_r && (ob_r == 0) && chunk_first_r;
      task_out.par_first = chunk_first_r;
      task_out.out_first = bt_first_r && (ob_r == 0) && chunk_first_r;
      task_out.acc_first = chunk_first_r;
      task_out.acc_last = last_chunk;
      task_out.res_last = cfg_r.res_en && bt_last_r && last_ob_layer;
      task_out.par_last = 1'b1;
      task_out.out_last = bt_last_r && last_ob_layer;
    end else begin
      task_out.in_row0 = 11'((bt_tr_r << th_log) << cfg_r.stride2);
      task_out.in_plane = is_dw ? dw_plane_r : desc_r.in_base[band_half_r];
      task_out.ib0 = is_dw ? ob_r : '0;
      task_out.nib = is_dw ? BLK_W'(1) : cfg_r.ib;
      task_out.wgt_word = wgt_word_r;
      task_out.out_plane = 11'(ob_off_r);
      task_out.par_word = par_word_r;
      task_out.in_half = band_half_r;
      task_out.wgt_half = grp_half_r;
      task_out.par_half = grp_half_r;
      task_out.in_first = bt_first_r && (ob_off_r == 0);
      task_out.in_last = bt_last_r && last_ob_group;
      task_out.wgt_first = band_first_r && bt_first_r && (ob_off_r == 0);
      task_out.wgt_last = last_band && bt_last_r && last_ob_group;
      task_out.res_first = cfg_r.res_en && bt_first_r && (ob_off_r == 0);
      task_out.par_first = band_first_r && bt_first_r && (ob_off_r == 0);
      task_out.out_first = bt_first_r && (ob_off_r == 0);
      task_out.acc_first = 1'b1;
      task_out.acc_last = 1'b1;
      task_out.res_last = cfg_r.res_en && bt_last_r && last_ob_group;
      task_out.par_last = last_band && bt_last_r && last_ob_group;
      task_out.out_last = bt_last_r && last_ob_group;
    end
  end

  assign o_task_valid = state_r inside {T_TASK, T_STASK};
  assign o_task = task_out;

  // Queue handshakes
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

endmodule
