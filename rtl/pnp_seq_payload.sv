// Tiler task payloads

module pnp_seq_payload
  import pnp_pkg::*;
  import pnp_seq_pkg::*;
(
    // The clock and reset time only the assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input logic i_clk,
    input logic i_rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input tiler_state_e i_state,
    // Only some fields of the layer and descriptor records are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input layer_cfg_t i_cfg,
    input desc_t i_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input tag_t i_tag,
    input serial_t i_serial,
    input logic i_last_strip,
    input logic i_last_group,
    input logic i_last_band,
    input logic i_last_chunk,
    input logic i_last_ob_group,
    input logic i_last_ob_layer,
    input tile_t i_strip_tc0,
    input tile_t i_strip_ntc,
    input tile_t i_next_tc0,
    input tile_t i_next_ntc,
    input logic signed [DIM_W:0] i_in_x0,
    input logic [DIM_W-1:0] i_in_cols,
    input logic signed [DIM_W:0] i_next_in_x0,
    input logic [DIM_W-1:0] i_next_in_cols,
    input tile_t i_store_col0,
    input tile_t i_store_cols,
    input blk_t i_ob0,
    input blk_t i_nob,
    input logic [13:0] i_grp_words,
    input logic i_grp_half,
    input addr_t i_grp_wgt_addr,
    input addr_t i_grp_par_addr,
    input addr_t i_grp_in_addr,
    input addr_t i_grp_res_addr,
    input addr_t i_grp_out_addr,
    input addr_t i_next_wgt_addr,
    input addr_t i_next_par_addr,
    input addr_t i_next_in_addr,
    input addr_t i_next_res_addr,
    input tile_t i_band_row0,
    input tile_t i_band_rows,
    input tile_t i_next_band_row0,
    input tile_t i_next_band_rows,
    input tile_t i_store_row0,
    input logic [DIM_W-1:0] i_store_rows,
    input logic i_band_half,
    input logic i_band_first,
    input tile_t i_bt_tr,
    input tile_t i_bt_tc,
    input cnt_t i_bt_nrows,
    input cnt_t i_bt_ncols,
    input cnt_t i_bt_tiles,
    input logic i_bt_first,
    input logic i_bt_last,
    input tile_t i_batch_row0,
    input blk_t i_ob,
    input blk_t i_ob_off,
    input logic [WBUF_AW-2:0] i_wgt_word,
    input logic [6:0] i_par_word,
    input spad_addr_t i_dw_plane,
    input addr_t i_ob_par_addr,
    input logic i_par_half,
    input logic i_ld_next,
    input blk_t i_ld_nob_held,
    input blk_t i_ib0,
    input blk_t i_nib,
    input logic i_chunk_half,
    input logic i_chunk_first,
    input addr_t i_chunk_wgt_addr,
    input addr_t i_chunk_in_addr,
    input spad_addr_t i_chunk_plane,
    output blk_t o_ld_nob,
    output logic o_ld_more,
    output logic o_ld_group_start,
    output qtask_t o_load,
    output qtask_t o_store,
    output ctask_t o_task
);

  logic [2:0] tw_log;
  logic [2:0] th_log;
  logic [DIM_W-1:0] k_size;
  logic is_dw;

  assign is_dw = (i_cfg.mode == MODE_DW);
  assign k_size = (i_cfg.mode inside {MODE_DIRECT, MODE_WINO2, MODE_WINO4, MODE_DW}) ?
      DIM_W'(3) : DIM_W'(1);
  assign tw_log = tile_w_log(i_cfg.mode);
  assign th_log = 3'(tile_h_log(i_cfg.mode));

  // First input row of an output row
  function automatic logic signed [DIM_W:0] in_y0_of(input logic stride2, input logic pad,
                                                     input tile_t row);
    return ((DIM_W + 1)'(row) << stride2) - (pad ? 1 : 0);
  endfunction

  // Input rows under a number of output rows
  function automatic logic [DIM_W-1:0] in_rows_of(input logic stride2, input logic [DIM_W-1:0] k,
                                                  input tile_t rows);
    return ((DIM_W'(rows) - DIM_W'(1)) << stride2) + k;
  endfunction

  // Output rows of the batch and the store image
  tile_t batch_row0;
  tile_t store_h;
  tile_t store_w;

  assign batch_row0 = tile_px(i_cfg.wino_s2, th_log, i_bt_tr);
  assign store_h = i_cfg.pooled ? i_cfg.out_h >> 1 : i_cfg.out_h;
  assign store_w = i_cfg.pooled ? i_cfg.out_w >> 1 : i_cfg.out_w;

  // Load one band ahead of the tasks, so that a band's input arrives while the
  // band before it computes. The load of band b + 1 is emitted after the tasks of
  // band b - 1, the last users of its slot, which keeps the queues free of deadlock.
  logic  ld_new_group;
  logic  ld_new_strip;
  tile_t ld_strip_tc0;
  tile_t ld_strip_ntc;
  tile_t ld_row0;
  tile_t ld_rows;
  logic  ld_half;
  logic  ld_grp_half;
  blk_t  ld_ob0;
  addr_t ld_wgt_addr;
  addr_t ld_par_addr;
  addr_t ld_in_addr;
  addr_t ld_res_addr;

  assign ld_new_group = i_ld_next && i_last_band;
  assign ld_new_strip = ld_new_group && i_last_group;
  assign o_ld_group_start = i_ld_next ? i_last_band : i_band_first;
  assign o_ld_more = !i_ld_next || !(i_last_band && i_last_group && i_last_strip);
  assign ld_strip_tc0 = ld_new_strip ? i_next_tc0 : i_strip_tc0;
  assign ld_strip_ntc = ld_new_strip ? i_next_ntc : i_strip_ntc;
  assign ld_row0 = i_ld_next ? i_next_band_row0 : i_band_row0;
  assign ld_rows = i_ld_next ? i_next_band_rows : i_band_rows;
  assign ld_half = i_band_half ^ i_ld_next;
  assign ld_grp_half = i_grp_half ^ ld_new_group;
  assign ld_ob0 = ld_new_strip ? '0 : (ld_new_group ? i_ob0 + i_nob : i_ob0);
  assign o_ld_nob = !ld_new_group ? i_nob : (((i_cfg.ob - ld_ob0) < BLK_W'(i_cfg.blocks)) ?
      (i_cfg.ob - ld_ob0) : BLK_W'(i_cfg.blocks));
  assign ld_wgt_addr = ld_new_strip ? i_desc.wgt_addr :
      (ld_new_group ? i_next_wgt_addr : i_grp_wgt_addr);
  assign ld_par_addr = ld_new_strip ? i_desc.par_addr :
      (ld_new_group ? i_next_par_addr : i_grp_par_addr);
  assign ld_in_addr = ld_new_strip ? i_desc.in_addr :
      (ld_new_group ? i_next_in_addr : i_grp_in_addr);
  assign ld_res_addr = ld_new_strip ? i_desc.res_addr :
      (ld_new_group ? i_next_res_addr : i_grp_res_addr);

  // Load and store payloads
  dma_task_t load;
  dma_task_t store;
  blk_t chunk_sets;
  logic [DIM_W-1:0] batch_in_rows;
  logic [DIM_W-1:0] band_in_rows;

  assign band_in_rows = in_rows_of(i_cfg.stride2, k_size, ld_rows);
  assign batch_in_rows = in_rows_of(
      i_cfg.stride2, k_size, tile_px(i_cfg.wino_s2, th_log, TILE_W'(i_bt_nrows))
  );

  // Sets of a sparse chunk, one per pair of its blocks
  assign chunk_sets = i_cfg.sparse ? (i_nib + BLK_W'(1)) >> 1 : i_nib;

  always_comb begin
    load = '0;
    load.desc_idx = i_cfg.desc_idx;
    load.fp16 = i_cfg.fp16;
    unique case (i_state)
      T_WGT, T_SWGT: begin
        load.kind = TASK_LOAD_WGT;
        load.slot = ((i_state == T_WGT) ? ld_grp_half : i_chunk_half) ? SLOT_WGT1 : SLOT_WGT0;
        load.ext_addr = (i_state == T_WGT) ? ld_wgt_addr : i_chunk_wgt_addr;
        load.lin_words = (i_state == T_WGT) ? i_grp_words :
            14'(chunk_sets * BLK_W'(i_cfg.pair_words));
        load.lin_dst = {((i_state == T_WGT) ? ld_grp_half : i_chunk_half), (WBUF_AW - 1)'(0)};
      end
      T_PAR, T_SPAR: begin
        load.kind = TASK_LOAD_PAR;
        load.slot = ((i_state == T_PAR) ? ld_grp_half : i_par_half) ? SLOT_PAR1 : SLOT_PAR0;
        load.ext_addr = (i_state == T_PAR) ? ld_par_addr : i_ob_par_addr;
        load.lin_words = (i_state == T_PAR) ? 14'(i_ld_nob_held * BLK_W'(PAR_WORDS)) :
            14'(PAR_WORDS);
        load.lin_dst = WBUF_AW'({((i_state == T_PAR) ? ld_grp_half : i_par_half), 7'd0});
      end
      T_RES: begin
        load.kind = TASK_LOAD_ACT;
        load.slot = ld_half ? SLOT_RES1 : SLOT_RES0;
        load.ext_addr = i_cfg.stream ? i_desc.res_addr : ld_res_addr;
        load.ext_row_pitch = i_desc.res_row_pitch;
        load.ext_plane_pitch = i_desc.res_plane_pitch;
        load.x0 = (DIM_W + 1)'(tile_px(i_cfg.wino_s2, tw_log, ld_strip_tc0));
        load.y0 = (DIM_W + 1)'(ld_row0);
        load.img_w = DIM_W'(i_cfg.out_w);
        load.img_h = DIM_W'(i_cfg.out_h);
        load.cols = DIM_W'(tile_px(i_cfg.wino_s2, tw_log, ld_strip_ntc));
        load.rows = DIM_W'(ld_rows);
        load.planes = 11'(i_cfg.stream ? i_cfg.ob : i_ld_nob_held);
        load.pad_value = {2{i_desc.post.zp_res}};
        load.sp.base = i_desc.res_base[ld_half];
        load.sp.row_pitch = i_desc.res_rp;
        load.sp.plane_pitch = i_desc.res_pp;
      end
      default: begin
        load.kind = TASK_LOAD_ACT;
        load.spad_ext = i_cfg.src_spad;
        load.ext_row_pitch = i_desc.in_row_pitch;
        load.ext_plane_pitch = i_desc.in_plane_pitch;
        load.x0 = ld_new_strip ? i_next_in_x0 : i_in_x0;
        load.img_w = i_cfg.eff_w;
        load.img_h = i_cfg.eff_h;
        load.cols = ld_new_strip ? i_next_in_cols : i_in_cols;
        load.pad_value = i_cfg.fp16 ? '0 : {2{i_desc.post.zp_in}};
        load.sp.row_pitch = i_desc.in_rp;
        load.sp.plane_pitch = i_desc.in_pp;
        if (i_state == T_SIN) begin
          load.slot = i_chunk_half ? SLOT_IN1 : SLOT_IN0;
          load.ext_addr = i_chunk_in_addr;
          load.y0 = in_y0_of(i_cfg.stride2, i_cfg.pad, i_batch_row0);
          load.rows = batch_in_rows;
          load.planes = 11'(i_nib);
          load.sp.base = i_desc.in_base[i_chunk_half];
        end else begin
          load.slot = ld_half ? SLOT_IN1 : SLOT_IN0;
          load.ext_addr = is_dw ? ld_in_addr : i_desc.in_addr;
          load.y0 = in_y0_of(i_cfg.stride2, i_cfg.pad, ld_row0);
          load.rows = band_in_rows;
          load.planes = 11'(is_dw ? i_ld_nob_held : i_cfg.ib);
          load.sp.base = i_desc.in_base[ld_half];
        end
      end
    endcase
  end

  always_comb begin
    store = '0;
    store.kind = TASK_STORE;
    store.desc_idx = i_cfg.desc_idx;
    store.slot = i_band_half ? SLOT_OUT1 : SLOT_OUT0;
    store.fp16 = i_cfg.fp16;
    store.spad_ext = i_cfg.dst_spad;
    store.desc_last = i_last_band && (i_cfg.stream || i_last_group) && i_last_strip;
    store.ext_addr = i_cfg.stream ? i_desc.out_addr : i_grp_out_addr;
    store.ext_row_pitch = i_desc.out_row_pitch;
    store.ext_plane_pitch = i_desc.out_plane_pitch;
    store.x0 = (DIM_W + 1)'(i_store_col0);
    store.y0 = (DIM_W + 1)'(i_store_row0);
    store.img_w = DIM_W'(store_w);
    store.img_h = DIM_W'(store_h);
    store.cols = DIM_W'(i_store_cols);
    store.rows = i_store_rows;
    store.planes = 11'(i_cfg.stream ? i_cfg.ob : i_nob);
    store.sp.base = i_desc.out_base[i_band_half];
    store.sp.row_pitch = i_desc.out_rp;
    store.sp.plane_pitch = i_desc.out_pp;
  end

  assign o_load.work = load;
  assign o_load.tag = i_tag;
  assign o_load.serial = i_serial;
  assign o_load.cont = (i_state inside {T_SWGT, T_SIN}) && !i_chunk_first;

  assign o_store.work = store;
  assign o_store.tag = i_tag;
  assign o_store.serial = i_serial;
  assign o_store.cont = 1'b0;

  // Compute task payload
  ctask_t task_out;

  always_comb begin
    task_out = '0;
    task_out.tag = i_tag;
    task_out.desc_idx = i_cfg.desc_idx;
    task_out.serial = i_serial;
    task_out.tr0 = i_bt_tr;
    task_out.tc0 = i_bt_tc;
    task_out.out_x0 = 13'(tile_px(i_cfg.wino_s2, tw_log, i_bt_tc));
    task_out.out_y0 = 11'(batch_row0);
    task_out.tile_cols = 11'(i_strip_ntc);
    task_out.ncols = i_bt_ncols;
    task_out.nrows = i_bt_nrows;
    task_out.tiles = i_bt_tiles;
    task_out.ob = i_ob;
    task_out.res_half = i_band_half;
    task_out.out_half = i_band_half;
    if ((i_state == T_STASK) && i_cfg.keep) begin
      // Chunk of a kept input: the band's slot, held from its first task to its last
      task_out.in_row0  = 11'(batch_row0 << i_cfg.stride2);
      task_out.in_plane = i_chunk_plane;
      task_out.in_half  = i_band_half;
      task_out.in_first = i_bt_first && (i_ob == 0) && i_chunk_first;
      task_out.in_last  = i_bt_last && i_last_ob_layer && i_last_chunk;
    end else if (i_state == T_STASK) begin
      // Chunk with input rows of its own
      task_out.in_row0  = '0;
      task_out.in_plane = i_desc.in_base[i_chunk_half];
      task_out.in_half  = i_chunk_half;
      task_out.in_first = 1'b1;
      task_out.in_last  = 1'b1;
    end
    if (i_state == T_STASK) begin
      task_out.ib0 = i_ib0;
      task_out.nib = i_nib;
      task_out.wgt_word = '0;
      task_out.out_plane = 11'(i_ob);
      task_out.par_word = '0;
      task_out.wgt_half = i_chunk_half;
      task_out.par_half = i_par_half;
      task_out.wgt_first = 1'b1;
      task_out.wgt_last = 1'b1;
      task_out.res_first = i_cfg.res_en && i_bt_first && (i_ob == 0) && i_chunk_first;
      task_out.par_first = i_chunk_first;
      task_out.out_first = i_bt_first && (i_ob == 0) && i_chunk_first;
      task_out.acc_first = i_chunk_first;
      task_out.acc_last = i_last_chunk;
      task_out.res_last = i_cfg.res_en && i_bt_last && i_last_ob_layer;
      task_out.par_last = 1'b1;
      task_out.out_last = i_bt_last && i_last_ob_layer;
    end else begin
      task_out.in_row0 = 11'(batch_row0 << i_cfg.stride2);
      task_out.in_plane = is_dw ? i_dw_plane : i_desc.in_base[i_band_half];
      task_out.ib0 = is_dw ? i_ob : '0;
      task_out.nib = is_dw ? BLK_W'(1) : i_cfg.ib;
      task_out.wgt_word = i_wgt_word;
      task_out.out_plane = 11'(i_ob_off);
      task_out.par_word = i_par_word;
      task_out.in_half = i_band_half;
      task_out.wgt_half = i_grp_half;
      task_out.par_half = i_grp_half;
      task_out.in_first = i_bt_first && (i_ob_off == 0);
      task_out.in_last = i_bt_last && i_last_ob_group;
      task_out.wgt_first = i_band_first && i_bt_first && (i_ob_off == 0);
      task_out.wgt_last = i_last_band && i_bt_last && i_last_ob_group;
      task_out.res_first = i_cfg.res_en && i_bt_first && (i_ob_off == 0);
      task_out.par_first = i_band_first && i_bt_first && (i_ob_off == 0);
      task_out.out_first = i_bt_first && (i_ob_off == 0);
      task_out.acc_first = 1'b1;
      task_out.acc_last = 1'b1;
      task_out.res_last = i_cfg.res_en && i_bt_last && i_last_ob_group;
      task_out.par_last = i_last_band && i_bt_last && i_last_ob_group;
      task_out.out_last = i_bt_last && i_last_ob_group;
    end
  end

  assign o_task = task_out;

`ifndef SYNTHESIS
  // Every activation load moves at least one row of one plane
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_state inside {T_IN, T_RES, T_SIN}) |-> (load.planes != 0) && (load.rows != 0));
`endif

endmodule
