// Test plan cover points

module pnp_cover
  import pnp_pkg::*;
  import pnp_seq_pkg::*;
#(
    parameter int unsigned SPAD_REQS = ITX_PORTS + VPU_WR_PORTS + VPU_RD_PORTS + DMA_WR_PORTS +
        DMA_RD_PORTS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_layer_start,
    // Only a few fields of the layer records are sampled
    /* verilator lint_off UNUSEDSIGNAL */
    input layer_cfg_t i_layer_cfg,
    input desc_t i_layer_desc,
    input layer_cfg_t i_tiler_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_tiler_busy,
    input tiler_state_e i_tiler_state,
    input logic i_task_ready,
    input blk_t i_group_ob0,
    input tile_t i_band_tr0,
    input blk_t i_chunk_ib0,
    input logic i_dma_err_valid,
    input err_code_e i_dma_err_code,
    input logic i_inval_valid,
    input inval_e i_inval_code,
    input logic i_abort,
    input logic [WR_SLOTS-1:0] i_write_busy,
    input logic i_seq_idle,
    input logic i_dma_idle,
    input logic [SPAD_REQS-1:0] i_bank_valid,
    input logic [SPAD_REQS-1:0] i_bank_gnt,
    input logic i_read_slot_free,
    input slot_state_e [SLOTS-1:0] i_slot_state,
    input logic i_step_valid,
    input logic i_step_ready,
    // Only the sparse fields of a step are sampled
    /* verilator lint_off UNUSEDSIGNAL */
    input step_t i_step,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_wset_valid,
    input wsel_t i_wset_sel
);

  // Scratchpad byte address in IN_ADDR and OUT_ADDR
  localparam int unsigned SPAD_BYTE_W = 20;

  // Tile size of the starting layer
  logic [TILE_W-1:0] tile_w_mask;
  logic [TILE_W-1:0] tile_h_mask;
  logic int8_start;
  logic fp16_start;

  always_comb begin
    unique case (i_layer_cfg.mode)
      MODE_WINO2: begin
        tile_w_mask = TILE_W'(1);
        tile_h_mask = TILE_W'(1);
      end
      MODE_WINO4: begin
        tile_w_mask = TILE_W'(3);
        tile_h_mask = TILE_W'(3);
      end
      default: begin
        tile_w_mask = TILE_W'(15);
        tile_h_mask = '0;
      end
    endcase
  end

  assign int8_start = i_layer_start && !i_layer_cfg.fp16;
  assign fp16_start = i_layer_start && i_layer_cfg.fp16;

  // Stride-2 Winograd geometry from the descriptor
  logic wino_s2_start;
  logic [DIM_W:0] wino_s2_padded_w;
  logic [DIM_W:0] wino_s2_padded_h;
  logic [DIM_W:0] wino_s2_out_w;
  logic [DIM_W:0] wino_s2_out_h;
  logic [DIM_W:0] wino_s2_tile_cols;
  logic wino_s2_narrow_w;
  logic wino_s2_narrow_h;
  logic wino_s2_strips;

  assign wino_s2_start = i_layer_start && i_layer_desc.mode == MODE_WINO2 && i_layer_desc.stride2;

  always_comb begin
    wino_s2_padded_w = (DIM_W + 1)'(i_layer_desc.in_w) + (i_layer_desc.pad ? 2 : 0);
    wino_s2_padded_h = (DIM_W + 1)'(i_layer_desc.in_h) + (i_layer_desc.pad ? 2 : 0);
    wino_s2_out_w = ((wino_s2_padded_w - 3) >> 1) + 1;
    wino_s2_out_h = ((wino_s2_padded_h - 3) >> 1) + 1;
    wino_s2_tile_cols = (wino_s2_out_w + 2) / 3;

    // Effective image narrower or shorter than the input
    wino_s2_narrow_w = 2 * wino_s2_out_w + 1 - (i_layer_desc.pad ? 1 : 0) <
        (DIM_W + 1)'(i_layer_desc.in_w);
    wino_s2_narrow_h = 2 * wino_s2_out_h + 1 - (i_layer_desc.pad ? 1 : 0) <
        (DIM_W + 1)'(i_layer_desc.in_h);

    wino_s2_strips = i_layer_desc.strip_tiles != '0 &&
        (DIM_W + 1)'(i_layer_desc.strip_tiles) < wino_s2_tile_cols;
  end

  // Sparse layer at its start
  logic sparse_start;
  logic [DIM_W-3:0] sparse_ib;

  assign sparse_start = i_layer_start && i_layer_desc.sparse;
  assign sparse_ib = (DIM_W - 2)'((i_layer_desc.in_c + DIM_W'(7)) >> 3);

  // Newest started layer, for events while it is in flight
  logic wino_s2_layer_r;
  logic wino_s2_layer_nxt;
  logic spad_out_r;
  logic spad_out_nxt;
  logic [SPAD_BYTE_W-1:0] spad_out_addr_r;
  logic [SPAD_BYTE_W-1:0] spad_out_addr_nxt;
  logic prev_valid_r;
  logic prev_valid_nxt;
  logic prev_sparse_r;
  logic prev_sparse_nxt;
  logic prev_dense_f2_r;
  logic prev_dense_f2_nxt;
  logic prev_direct_r;
  logic prev_direct_nxt;
  logic prev_fp16_r;
  logic prev_fp16_nxt;

  // Kind of the starting layer
  logic start_dense_f2;
  logic start_direct;

  assign start_dense_f2 = i_layer_desc.mode == MODE_WINO2 && !i_layer_desc.fp16 &&
      !i_layer_desc.stride2 && !i_layer_desc.sparse;
  assign start_direct = i_layer_desc.mode == MODE_DIRECT && !i_layer_desc.fp16;

  always_comb begin
    wino_s2_layer_nxt = wino_s2_layer_r;
    spad_out_nxt = spad_out_r;
    spad_out_addr_nxt = spad_out_addr_r;
    prev_valid_nxt = prev_valid_r;
    prev_sparse_nxt = prev_sparse_r;
    prev_dense_f2_nxt = prev_dense_f2_r;
    prev_direct_nxt = prev_direct_r;
    prev_fp16_nxt = prev_fp16_r;
    if (i_layer_start) begin
      wino_s2_layer_nxt = i_layer_desc.mode == MODE_WINO2 && i_layer_desc.stride2;
      spad_out_nxt = i_layer_desc.dst_spad;
      spad_out_addr_nxt = i_layer_desc.out_addr[SPAD_BYTE_W-1:0];
      prev_valid_nxt = 1'b1;
      prev_sparse_nxt = i_layer_desc.sparse;
      prev_dense_f2_nxt = start_dense_f2;
      prev_direct_nxt = start_direct;
      prev_fp16_nxt = i_layer_desc.fp16;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wino_s2_layer_r <= 1'b0;
      spad_out_r <= 1'b0;
      spad_out_addr_r <= '0;
      prev_valid_r <= 1'b0;
      prev_sparse_r <= 1'b0;
      prev_dense_f2_r <= 1'b0;
      prev_direct_r <= 1'b0;
      prev_fp16_r <= 1'b0;
    end else begin
      wino_s2_layer_r <= wino_s2_layer_nxt;
      spad_out_r <= spad_out_nxt;
      spad_out_addr_r <= spad_out_addr_nxt;
      prev_valid_r <= prev_valid_nxt;
      prev_sparse_r <= prev_sparse_nxt;
      prev_dense_f2_r <= prev_dense_f2_nxt;
      prev_direct_r <= prev_direct_nxt;
      prev_fp16_r <= prev_fp16_nxt;
    end
  end

  // A layer that starts without fence while the layer before it still holds a slot.
  // The sequencer is never idle at a start, so only the slots show an older layer in flight.
  logic slots_held;
  logic unfenced_start;

  always_comb begin
    slots_held = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      slots_held |= i_slot_state[slot] != SLOT_FREE;
    end
  end

  assign unfenced_start = i_layer_start && !i_layer_desc.fence && prev_valid_r && slots_held;

  // Stride-2 Winograd layer in flight
  logic wino_s2_busy;
  logic wino_s2_writing;
  logic wino_s2_tiling;

  assign wino_s2_busy = wino_s2_layer_r && !i_seq_idle;
  assign wino_s2_writing = wino_s2_layer_r && i_write_busy != '0;
  assign wino_s2_tiling = i_tiler_busy && i_tiler_cfg.mode == MODE_WINO2 && i_tiler_cfg.stride2;

  // Modes and formats
  c_int8_direct :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      int8_start && i_layer_cfg.mode == MODE_DIRECT);
  c_int8_wino2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      int8_start && i_layer_cfg.mode == MODE_WINO2);
  c_int8_depthwise :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      int8_start && i_layer_cfg.mode == MODE_DW);
  c_int8_conv1x1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      int8_start && i_layer_cfg.mode == MODE_CONV1);
  c_int8_matmul :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      int8_start && i_layer_cfg.mode == MODE_MATMUL);
  c_fp16_direct :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      fp16_start && i_layer_cfg.mode == MODE_DIRECT);
  c_fp16_wino2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      fp16_start && i_layer_cfg.mode == MODE_WINO2);
  c_fp16_wino4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      fp16_start && i_layer_cfg.mode == MODE_WINO4);

  // Stride 2 in each mode that takes it
  c_stride2_direct :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_layer_start && i_layer_cfg.stride2 && i_layer_cfg.mode == MODE_DIRECT);
  c_stride2_depthwise :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_layer_start && i_layer_cfg.stride2 && i_layer_cfg.mode == MODE_DW);
  c_stride2_conv1x1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_layer_start && i_layer_cfg.stride2 && i_layer_cfg.mode == MODE_CONV1);

  // Stride-2 Winograd
  c_stride2_wino2_int8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wino_s2_start && !i_layer_desc.fp16);
  c_stride2_wino2_fp16 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wino_s2_start && i_layer_desc.fp16);
  c_stride2_wino2_pad :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wino_s2_start && i_layer_desc.pad);
  c_stride2_wino2_no_pad :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wino_s2_start && !i_layer_desc.pad);
  c_stride2_wino2_narrow_w :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wino_s2_start && wino_s2_narrow_w);
  c_stride2_wino2_narrow_h :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wino_s2_start && wino_s2_narrow_h);
  c_stride2_wino2_fp16_narrow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      wino_s2_start && i_layer_desc.fp16 && (wino_s2_narrow_w || wino_s2_narrow_h));
  c_stride2_wino2_partial_right :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wino_s2_start && wino_s2_out_w % 3 != 0);
  c_stride2_wino2_partial_bottom :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wino_s2_start && wino_s2_out_h % 3 != 0);
  c_stride2_wino2_out_width_one :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wino_s2_start && wino_s2_out_w == 1);
  c_stride2_wino2_out_height_one :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wino_s2_start && wino_s2_out_h == 1);
  c_stride2_wino2_odd_tiles :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      wino_s2_start && !i_layer_desc.fp16 && wino_s2_tile_cols[0]);
  c_stride2_wino2_zero_point_pad :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      wino_s2_start && !i_layer_desc.fp16 && i_layer_desc.pad && i_layer_desc.post.zp_in != '0);
  c_stride2_wino2_residual :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wino_s2_start && i_layer_desc.post.res_en);
  c_stride2_wino2_strips :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wino_s2_start && wino_s2_strips);
  c_stride2_wino2_src_spad :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      wino_s2_start && i_layer_desc.src_spad && spad_out_r &&
      i_layer_desc.in_addr[SPAD_BYTE_W-1:0] == spad_out_addr_r);
  c_stride2_wino2_bands :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wino_s2_tiling && i_band_tr0 != '0);
  c_stride2_wino2_weight_groups :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wino_s2_tiling && i_group_ob0 != '0);
  c_stride2_wino2_stream_chunks :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      wino_s2_tiling && i_tiler_cfg.stream && !i_tiler_cfg.keep && i_chunk_ib0 != '0);
  c_stride2_wino2_stream_keep :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      wino_s2_tiling && i_tiler_cfg.stream && i_tiler_cfg.keep && i_chunk_ib0 != '0);
  c_stride2_wino2_abort :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $rose(i_abort) && wino_s2_busy);
  c_stride2_wino2_abort_writes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $rose(i_abort) && wino_s2_writing);
  c_stride2_wino2_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dma_err_valid && wino_s2_layer_r && i_dma_err_code inside {ERR_RD_SLVERR, ERR_RD_DECERR,
      ERR_WR_SLVERR, ERR_WR_DECERR});
  c_stride2_wino2_reset :
  cover property (@(posedge i_clk) (i_rst_n && wino_s2_busy) ##1 !i_rst_n);

  // Sparse Winograd-domain weights
  c_sparse_resident :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sparse_start && !i_layer_cfg.stream);
  c_sparse_stream :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      sparse_start && i_layer_cfg.stream && !i_layer_cfg.keep);
  c_sparse_stream_keep :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      sparse_start && i_layer_cfg.stream && i_layer_cfg.keep);
  c_sparse_odd_ib :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sparse_start && sparse_ib[0]);
  c_sparse_stream_odd_ib :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      sparse_start && i_layer_cfg.stream && sparse_ib[0] && sparse_ib != (DIM_W - 2)'(1));
  // Array steps of pair passes and sets with selects
  logic sparse_step;

  assign sparse_step = i_step_valid && i_step_ready && i_step.sparse && !i_step.idle;

  c_sparse_pair_step_resident :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      sparse_step && i_step.pair_mask != '0 && !i_tiler_cfg.stream);
  c_sparse_pair_step_stream :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      sparse_step && i_step.pair_mask != '0 && i_tiler_cfg.stream);
  c_sparse_odd_pair_step :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sparse_step && i_step.pair_mask == '0);
  c_sparse_selects_mixed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wset_valid && i_wset_sel != '0 && ~i_wset_sel != '0);

  c_sparse_after_dense_f2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      unfenced_start && i_layer_desc.sparse && prev_dense_f2_r);
  c_sparse_after_direct :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      unfenced_start && i_layer_desc.sparse && prev_direct_r);
  c_sparse_after_fp16 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      unfenced_start && i_layer_desc.sparse && prev_fp16_r);
  c_dense_f2_after_sparse :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      unfenced_start && start_dense_f2 && prev_sparse_r);
  c_direct_after_sparse :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      unfenced_start && start_direct && prev_sparse_r);
  c_fp16_after_sparse :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      unfenced_start && i_layer_desc.fp16 && prev_sparse_r);

  // Sparse descriptors refused, read from the tiler's descriptor input
  c_sparse_invalid_fmt_mode :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inval_valid && i_inval_code == INV_FMT_MODE && i_layer_desc.sparse);
  c_sparse_invalid_stride_mode :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inval_valid && i_inval_code == INV_STRIDE_MODE && i_layer_desc.sparse);
  c_sparse_invalid_blocks :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inval_valid && i_inval_code == INV_BLOCKS && i_layer_desc.sparse);
  c_sparse_invalid_group_fit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inval_valid && i_inval_code == INV_GROUP_FIT && i_layer_desc.sparse);

  // Post-processing
  c_pool_max :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_layer_start && i_layer_desc.post.pool == POOL_MAX);
  c_pool_avg :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_layer_start && i_layer_desc.post.pool == POOL_AVG);
  c_pool_wino2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_layer_start && i_layer_desc.post.pool != POOL_NONE && i_layer_cfg.mode == MODE_WINO2);
  c_residual :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_layer_start && i_layer_cfg.res_en);
  c_act_none :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_layer_start && i_layer_desc.post.act == ACT_NONE);
  c_act_relu :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_layer_start && i_layer_desc.post.act == ACT_RELU);
  c_act_relu6 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_layer_start && i_layer_desc.post.act == ACT_RELU6);
  c_act_leaky :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_layer_start && i_layer_desc.post.act == ACT_LEAKY);

  // Loop nest
  c_stream_order :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_layer_start && i_layer_cfg.stream);
  c_stream_chunks :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tiler_busy && i_tiler_cfg.stream && i_chunk_ib0 != '0);
  c_stream_task_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tiler_state == T_STASK && !i_task_ready);
  c_weight_groups :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_tiler_busy && i_group_ob0 != '0);
  c_bands :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_tiler_busy && i_band_tr0 != '0);
  c_partial_right :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_layer_start && (i_layer_cfg.out_w & tile_w_mask) != '0);
  c_partial_bottom :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_layer_start && (i_layer_cfg.out_h & tile_h_mask) != '0);
  c_out_width_one :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_layer_start && i_layer_cfg.out_w == TILE_W'(1));
  c_src_spad :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_layer_start && i_layer_cfg.src_spad);
  c_dst_spad :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_layer_start && i_layer_cfg.dst_spad);

  // Errors of each kind
  c_error_rd_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dma_err_valid && i_dma_err_code == ERR_RD_SLVERR);
  c_error_rd_decerr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dma_err_valid && i_dma_err_code == ERR_RD_DECERR);
  c_error_wr_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dma_err_valid && i_dma_err_code == ERR_WR_SLVERR);
  c_error_wr_decerr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dma_err_valid && i_dma_err_code == ERR_WR_DECERR);
  c_error_fetch_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dma_err_valid && i_dma_err_code == ERR_FETCH_SLV);
  c_error_fetch_decerr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dma_err_valid && i_dma_err_code == ERR_FETCH_DEC);

  // Every descriptor check
  c_invalid_mode :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inval_valid && i_inval_code == INV_MODE);
  c_invalid_fmt_mode :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inval_valid && i_inval_code == INV_FMT_MODE);
  c_invalid_stride_mode :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inval_valid && i_inval_code == INV_STRIDE_MODE);
  c_invalid_pad_mode :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inval_valid && i_inval_code == INV_PAD_MODE);
  c_invalid_pool :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inval_valid && i_inval_code == INV_POOL);
  c_invalid_size :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inval_valid && i_inval_code == INV_SIZE);
  c_invalid_channels :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inval_valid && i_inval_code == INV_CHANNELS);
  c_invalid_band :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inval_valid && i_inval_code == INV_BAND);
  c_invalid_blocks :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inval_valid && i_inval_code == INV_BLOCKS);
  c_invalid_region_fit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inval_valid && i_inval_code == INV_REGION_FIT);
  c_invalid_overlap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inval_valid && i_inval_code == INV_OVERLAP);
  c_invalid_group_fit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inval_valid && i_inval_code == INV_GROUP_FIT);
  c_invalid_pitch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inval_valid && i_inval_code == INV_PITCH);

  // Abort and reset under traffic
  c_abort :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $rose(i_abort));
  c_abort_layer :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $rose(i_abort) && !i_seq_idle);
  c_abort_writes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $rose(i_abort) && i_write_busy != '0);
  c_reset_mid_traffic :
  cover property (@(posedge i_clk) (i_rst_n && !(i_seq_idle && i_dma_idle)) ##1 !i_rst_n);

  // Scratchpad and read buffer pressure
  c_bank_conflict :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_bank_valid & ~i_bank_gnt) != '0);
  c_read_buffer_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_read_slot_free);

  // Every scoreboard slot in every state
  c_in0_free :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_IN0] == SLOT_FREE);
  c_in0_dma :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_IN0] == SLOT_DMA);
  c_in0_ready :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_IN0] == SLOT_READY);
  c_in0_user :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_IN0] == SLOT_USER);
  c_in1_free :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_IN1] == SLOT_FREE);
  c_in1_dma :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_IN1] == SLOT_DMA);
  c_in1_ready :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_IN1] == SLOT_READY);
  c_in1_user :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_IN1] == SLOT_USER);
  c_res0_free :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_RES0] == SLOT_FREE);
  c_res0_dma :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_RES0] == SLOT_DMA);
  c_res0_ready :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_RES0] == SLOT_READY);
  c_res0_user :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_RES0] == SLOT_USER);
  c_res1_free :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_RES1] == SLOT_FREE);
  c_res1_dma :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_RES1] == SLOT_DMA);
  c_res1_ready :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_RES1] == SLOT_READY);
  c_res1_user :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_RES1] == SLOT_USER);
  c_out0_free :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_OUT0] == SLOT_FREE);
  c_out0_dma :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_OUT0] == SLOT_DMA);
  c_out0_ready :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_OUT0] == SLOT_READY);
  c_out0_user :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_OUT0] == SLOT_USER);
  c_out1_free :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_OUT1] == SLOT_FREE);
  c_out1_dma :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_OUT1] == SLOT_DMA);
  c_out1_ready :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_OUT1] == SLOT_READY);
  c_out1_user :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_OUT1] == SLOT_USER);
  c_wgt0_free :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_WGT0] == SLOT_FREE);
  c_wgt0_dma :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_WGT0] == SLOT_DMA);
  c_wgt0_ready :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_WGT0] == SLOT_READY);
  c_wgt0_user :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_WGT0] == SLOT_USER);
  c_wgt1_free :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_WGT1] == SLOT_FREE);
  c_wgt1_dma :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_WGT1] == SLOT_DMA);
  c_wgt1_ready :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_WGT1] == SLOT_READY);
  c_wgt1_user :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_WGT1] == SLOT_USER);
  c_par0_free :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_PAR0] == SLOT_FREE);
  c_par0_dma :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_PAR0] == SLOT_DMA);
  c_par0_ready :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_PAR0] == SLOT_READY);
  c_par0_user :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_PAR0] == SLOT_USER);
  c_par1_free :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_PAR1] == SLOT_FREE);
  c_par1_dma :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_PAR1] == SLOT_DMA);
  c_par1_ready :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_PAR1] == SLOT_READY);
  c_par1_user :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_state[SLOT_PAR1] == SLOT_USER);

endmodule

bind pnp_top pnp_cover u_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_layer_start   (u_seq.u_tiler.i_start),
    .i_layer_cfg     (u_seq.u_tiler.i_cfg),
    .i_layer_desc    (u_seq.u_tiler.i_desc),
    .i_tiler_busy    (u_seq.u_tiler.o_busy),
    .i_tiler_state   (u_seq.u_tiler.state_r),
    .i_task_ready    (u_seq.u_tiler.i_task_ready),
    .i_tiler_cfg     (u_seq.u_tiler.cfg_r),
    .i_group_ob0     (u_seq.u_tiler.ob0_r),
    .i_band_tr0      (u_seq.u_tiler.band_tr0_r),
    .i_chunk_ib0     (u_seq.u_tiler.ib0_r),
    .i_dma_err_valid (dma_err_valid),
    .i_dma_err_code  (dma_err_code),
    .i_inval_valid   (seq_inval_valid),
    .i_inval_code    (seq_inval_code),
    .i_abort         (cmd_abort),
    .i_write_busy    (u_dma.u_wr.busy_r),
    .i_seq_idle      (seq_idle),
    .i_dma_idle      (dma_idle),
    .i_bank_valid    (u_spad.req_valid),
    .i_bank_gnt      (u_spad.gnt),
    .i_read_slot_free(u_dma.u_rd.slot_free),
    .i_slot_state    (u_seq.slot_state),
    .i_step_valid    (seq_step_valid),
    .i_step_ready    (itx_step_ready),
    .i_step          (seq_step),
    .i_wset_valid    (ktx_wset_valid),
    .i_wset_sel      (ktx_wset_sel)
);
