// Sequencer internal types

package pnp_seq_pkg;
  import pnp_pkg::*;

  // Layers in flight
  localparam int unsigned LAYERS = 4;
  localparam int unsigned TAG_W = 2;

  // Extents a layer claims
  localparam int unsigned SPANS = 8;

  // Tile and block counters
  localparam int unsigned TILE_W = 13;
  localparam int unsigned BLK_W = 11;
  localparam int unsigned CNT_W = 7;
  localparam int unsigned SERIAL_W = 8;

  // Parameter words per output block
  localparam int unsigned PAR_WORDS = LANES * 16 / (PBUF_WW / 8);

  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [TILE_W-1:0] tile_t;
  typedef logic [BLK_W-1:0] blk_t;
  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [SERIAL_W-1:0] serial_t;

  typedef struct packed {
    logic used;
    spad_addr_t lo;
    spad_addr_t hi;
  } span_t;

  typedef span_t [SPANS-1:0] spans_t;

  // Derived layer geometry
  typedef struct packed {
    idx_t desc_idx;
    mode_e mode;
    logic fp16;
    logic stride2;
    logic wino_s2;
    logic sparse;
    logic pad;
    logic stream;
    logic src_spad;
    logic dst_spad;
    logic pooled;
    logic pool_pairs;
    logic res_en;
    logic [7:0] band_rows;
    logic [7:0] blocks;
    tile_t out_w;
    tile_t out_h;
    tile_t tc;
    tile_t tr;
    blk_t ib;
    blk_t ob;
    cnt_t batch_rows;
    tile_t strip_tc;
    logic [5:0] pair_words;
    logic [15:0] group_pair_words;
    logic [LANES-1:0] in_mask_last;
    logic [LANES-1:0] out_mask_last;
    logic [DIM_W-1:0] band_in_rows;
    logic [DIM_W-1:0] band_in_cols;
    logic [DIM_W-1:0] eff_w;
    logic [DIM_W-1:0] eff_h;
    spad_addr_t in_ext;
    spad_addr_t res_ext;
    spad_addr_t out_ext;
    logic [31:0] group_wgt_bytes;
    logic [31:0] chunk_wgt_bytes;
    logic [31:0] ob_wgt_bytes;
    addr_t group_in_stride;
    addr_t group_res_stride;
    addr_t group_out_stride;
    addr_t chunk_in_stride;
    logic keep;
    blk_t chunk_max;
    blk_t chunk_big;
    spad_addr_t chunk_plane_stride;
    spans_t spans;
  } layer_cfg_t;

  // Tiler loop nest states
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

  // Compute task
  typedef struct packed {
    tag_t tag;
    idx_t desc_idx;
    serial_t serial;
    tile_t tr0;
    tile_t tc0;
    logic [12:0] out_x0;
    logic [10:0] out_y0;
    logic [10:0] tile_cols;
    cnt_t ncols;
    cnt_t nrows;
    cnt_t tiles;
    logic [10:0] in_row0;
    spad_addr_t in_plane;
    blk_t ib0;
    blk_t nib;
    logic [WBUF_AW-2:0] wgt_word;
    blk_t ob;
    logic [10:0] out_plane;
    logic [6:0] par_word;
    logic in_half;
    logic wgt_half;
    logic res_half;
    logic par_half;
    logic out_half;
    logic in_first;
    logic in_last;
    logic wgt_first;
    logic wgt_last;
    logic res_first;
    logic par_first;
    logic out_first;
    logic acc_first;
    logic acc_last;
    logic res_last;
    logic par_last;
    logic out_last;
  } ctask_t;

  // Queued load or store
  typedef struct packed {
    dma_task_t work;
    tag_t tag;
    serial_t serial;
    logic cont;
  } qtask_t;

  // Drop and abort controls
  typedef struct packed {
    logic abort_all;
    logic drop_valid;
    idx_t drop_idx;
    idx_t cons_idx;
    idx_t ring_mask;
  } drop_t;

  // Match dropped descriptors
  function automatic logic is_dropped(input drop_t ctl, input idx_t idx);
    idx_t age_drop;
    idx_t age_idx;
    age_drop = (ctl.drop_idx - ctl.cons_idx) & ctl.ring_mask;
    age_idx  = (idx - ctl.cons_idx) & ctl.ring_mask;
    return ctl.abort_all || (ctl.drop_valid && (age_idx >= age_drop));
  endfunction

  // Overlap of two extents
  function automatic logic span_overlap(input span_t a, input span_t b);
    return a.used && b.used && (a.lo <= b.hi) && (b.lo <= a.hi);
  endfunction

  // Log2 of the tile width and height in output pixels
  function automatic logic [2:0] tile_w_log(input mode_e mode);
    unique case (mode)
      MODE_WINO2: return 3'd1;
      MODE_WINO4: return 3'd2;
      default: return 3'd4;
    endcase
  endfunction

  function automatic logic [1:0] tile_h_log(input mode_e mode);
    unique case (mode)
      MODE_WINO2: return 2'd1;
      MODE_WINO4: return 2'd2;
      default: return 2'd0;
    endcase
  endfunction

  // Output pixels of a tile count
  function automatic tile_t tile_px(input logic wino_s2, input logic [2:0] shift,
                                    input tile_t tiles);
    return wino_s2 ? (tiles << 1) + tiles : tiles << shift;
  endfunction

endpackage
