// Input transform line buffer

module pnp_itx_fetch
  import pnp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_step_valid,
    input step_t i_step,
    output logic o_step_ready,
    output logic [ITX_PORTS-1:0] o_sp_valid,
    output spad_addr_t [ITX_PORTS-1:0] o_sp_addr,
    input logic [ITX_PORTS-1:0] i_sp_gnt,
    input spad_word_t [ITX_PORTS-1:0] i_sp_rdata,
    input logic [ITX_PORTS-1:0] i_sp_rvalid,
    output logic o_win_valid,
    output step_t o_win_step,
    output spad_word_t [ITX_PORTS-1:0] o_window,
    input logic i_clear,
    output logic o_idle
);

  localparam int unsigned WORD_SLOTS = ITX_PORTS;
  localparam int unsigned SHIFT_W = $clog2(WORD_SLOTS);
  localparam int unsigned WINO_COLS = 4;
  localparam int unsigned WINO_ROWS = 4;
  localparam int unsigned COL_W = 12;
  localparam int unsigned FIFO_DEPTH = 2;

  typedef logic [WORD_SLOTS-1:0] slot_mask_t;
  typedef logic [COL_W-1:0] col_t;
  typedef logic [SHIFT_W-1:0] shift_t;

  // Step buffer
  step_t fifo_r[FIFO_DEPTH];
  logic fifo_wr_ptr_r;
  logic fifo_rd_ptr_r;
  logic [1:0] fifo_count_r;
  logic fifo_push;
  logic fifo_pop;
  step_t head;

  // Row stage
  logic row_valid_r;
  step_t row_step_r;
  spad_addr_t row_base_r;
  logic row_advance;
  spad_addr_t head_base;

  // Request stage, one scratchpad lane per window slot
  logic req_valid_r;
  step_t req_step_r;
  slot_mask_t req_pend_r;
  spad_addr_t [WORD_SLOTS-1:0] req_addr_r;
  slot_mask_t req_reuse_r;
  shift_t req_shift_r;
  logic req_done;

  // Window slots of the step leaving the row stage
  logic row_wino;
  col_t row_col;
  logic [4:0] row_words;
  slot_mask_t row_need;
  spad_addr_t [WORD_SLOTS-1:0] row_addr;
  spad_addr_t [WINO_ROWS-1:0] row_offset;

  // Previous step of the pass
  logic key_valid_r;
  spad_addr_t key_plane_r;
  logic [15:0] key_pitch_r;
  logic [10:0] key_iy_r;
  col_t key_col_r;
  slot_mask_t key_need_r;
  logic row_continues;
  col_t row_col_shift;
  slot_mask_t row_reuse;
  slot_mask_t key_need_moved;

  // Read latency stages
  logic [SPAD_RD_LAT-1:0] lat_valid_r;
  step_t lat_step_r[SPAD_RD_LAT];
  slot_mask_t lat_reuse_r[SPAD_RD_LAT];
  shift_t lat_shift_r[SPAD_RD_LAT];

  // Window assembly
  spad_word_t [WORD_SLOTS-1:0] hold_r;
  spad_word_t [WORD_SLOTS-1:0] window_r;
  spad_word_t [WORD_SLOTS-1:0] shift_stage[SHIFT_W+1];
  spad_word_t [WORD_SLOTS-1:0] shifted;
  spad_word_t [WORD_SLOTS-1:0] assembled;
  logic win_valid_r;
  step_t win_step_r;
  logic arrive_valid;
  step_t arrive_step;
  slot_mask_t arrive_reuse;
  shift_t arrive_shift;

  // Accept steps into a two-entry buffer so that ready comes from a register
  assign o_step_ready = (fifo_count_r != 2'(FIFO_DEPTH));
  assign fifo_push = i_step_valid & o_step_ready;
  assign head = fifo_r[fifo_rd_ptr_r];
  assign fifo_pop = (fifo_count_r != '0) & (~row_valid_r | row_advance);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_wr_ptr_r <= 1'b0;
      fifo_rd_ptr_r <= 1'b0;
      fifo_count_r  <= '0;
    end else if (i_clear) begin
      fifo_wr_ptr_r <= 1'b0;
      fifo_rd_ptr_r <= 1'b0;
      fifo_count_r  <= '0;
    end else begin
      if (fifo_push) begin
        fifo_wr_ptr_r <= ~fifo_wr_ptr_r;
      end
      if (fifo_pop) begin
        fifo_rd_ptr_r <= ~fifo_rd_ptr_r;
      end
      fifo_count_r <= fifo_count_r + 2'(fifo_push) - 2'(fifo_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (fifo_push) begin
      fifo_r[fifo_wr_ptr_r] <= i_step;
    end
  end

  // Compute the first row address
  assign head_base = head.plane_base + spad_addr_t'(head.iy * head.row_pitch);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_valid_r <= 1'b0;
    end else if (i_clear) begin
      row_valid_r <= 1'b0;
    end else if (fifo_pop) begin
      row_valid_r <= 1'b1;
    end else if (row_advance) begin
      row_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fifo_pop) begin
      row_step_r <= head;
      row_base_r <= head_base;
    end
  end

  // Map window slots to words, one row of 16 in direct modes and 4 rows of 4 in F(2x2)
  assign row_wino = (row_step_r.mode == MODE_WINO2);
  assign row_col = col_t'(row_step_r.ix >> 1);
  assign row_offset[0] = '0;
  assign row_offset[1] = spad_addr_t'(row_step_r.row_pitch);
  assign row_offset[2] = spad_addr_t'(row_step_r.row_pitch << 1);
  assign row_offset[3] = spad_addr_t'(row_step_r.row_pitch << 1) + spad_addr_t'(row_step_r.row_pitch);

  always_comb begin
    if (row_wino) begin
      row_words = 5'd2 + 5'(row_step_r.ix[0]);
    end else if (row_step_r.stride2) begin
      row_words = 5'd16;
    end else begin
      row_words = 5'd8 + 5'(row_step_r.ix[0]);
    end
  end

  always_comb begin
    for (int j = 0; j < WORD_SLOTS; j++) begin
      if (row_wino) begin
        row_need[j] = ~row_step_r.idle & (5'(j % WINO_COLS) < row_words);
        row_addr[j] = row_base_r + row_offset[j/WINO_COLS] + spad_addr_t'(row_col) +
            spad_addr_t'(j % WINO_COLS);
      end else begin
        row_need[j] = ~row_step_r.idle & (5'(j) < row_words);
        row_addr[j] = row_base_r + spad_addr_t'(row_col) + spad_addr_t'(j);
      end
    end
  end

  // Reuse the words the window shares with the previous step of the pass
  assign row_col_shift = row_col - key_col_r;
  assign row_continues = key_valid_r & ~row_step_r.idle &
      (row_step_r.plane_base == key_plane_r) & (row_step_r.row_pitch == key_pitch_r) &
      (row_step_r.iy == key_iy_r) & (row_col >= key_col_r) &
      (row_col_shift < col_t'(WORD_SLOTS));

  assign key_need_moved = key_need_r >> row_col_shift;

  always_comb begin
    for (int j = 0; j < WORD_SLOTS; j++) begin
      row_reuse[j] = row_continues & row_need[j] & key_need_moved[j];
      if (row_wino && (j % WINO_COLS) + int'(row_col_shift) >= WINO_COLS) begin
        row_reuse[j] = 1'b0;
      end
    end
  end


  // Hold the previous step's key. Drop it at a task end, because the DMA may reload the
  // region before the next task reads it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_valid_r <= 1'b0;
    end else if (i_clear) begin
      key_valid_r <= 1'b0;
    end else if (row_advance) begin
      if (row_step_r.task_last) begin
        key_valid_r <= 1'b0;
      end else if (!row_step_r.idle) begin
        key_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (row_advance && !row_step_r.idle) begin
      key_plane_r <= row_step_r.plane_base;
      key_pitch_r <= row_step_r.row_pitch;
      key_iy_r <= row_step_r.iy;
      key_col_r <= row_col;
      key_need_r <= row_need;
    end
  end

  // Issue the missing words and hold each request until it is granted
  assign req_done = req_valid_r & ((req_pend_r & ~i_sp_gnt) == '0);
  assign row_advance = row_valid_r & (~req_valid_r | req_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      req_pend_r  <= '0;
    end else if (i_clear) begin
      req_valid_r <= 1'b0;
      req_pend_r  <= '0;
    end else if (row_advance) begin
      req_valid_r <= 1'b1;
      req_pend_r  <= row_need & ~row_reuse;
    end else begin
      if (req_done) begin
        req_valid_r <= 1'b0;
      end
      req_pend_r <= req_pend_r & ~i_sp_gnt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (row_advance) begin
      req_step_r  <= row_step_r;
      req_addr_r  <= row_addr;
      req_reuse_r <= row_reuse;
      req_shift_r <= shift_t'(row_col_shift);
    end
  end

  assign o_sp_valid = req_pend_r;
  assign o_sp_addr  = req_addr_r;

  // Wait out the read latency after the last grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lat_valid_r <= '0;
    end else if (i_clear) begin
      lat_valid_r <= '0;
    end else begin
      lat_valid_r <= {lat_valid_r[SPAD_RD_LAT-2:0], req_done};
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_done) begin
      lat_step_r[0]  <= req_step_r;
      lat_reuse_r[0] <= req_reuse_r;
      lat_shift_r[0] <= req_shift_r;
    end
    for (int s = 1; s < SPAD_RD_LAT; s++) begin
      if (lat_valid_r[s-1]) begin
        lat_step_r[s]  <= lat_step_r[s-1];
        lat_reuse_r[s] <= lat_reuse_r[s-1];
        lat_shift_r[s] <= lat_shift_r[s-1];
      end
    end
  end

  assign arrive_valid = lat_valid_r[SPAD_RD_LAT-1];
  assign arrive_step  = lat_step_r[SPAD_RD_LAT-1];
  assign arrive_reuse = lat_reuse_r[SPAD_RD_LAT-1];
  assign arrive_shift = lat_shift_r[SPAD_RD_LAT-1];

  // Keep words that return before the step's last one
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < WORD_SLOTS; j++) begin
      if (i_sp_rvalid[j]) begin
        hold_r[j] <= i_sp_rdata[j];
      end
    end
  end

  // Move the previous window left by the column shift
  always_comb begin
    shift_stage[0] = window_r;
    for (int level = 0; level < SHIFT_W; level++) begin
      for (int j = 0; j < WORD_SLOTS; j++) begin
        if (!arrive_shift[level]) begin
          shift_stage[level+1][j] = shift_stage[level][j];
        end else if (j + (1 << level) < WORD_SLOTS) begin
          shift_stage[level+1][j] = shift_stage[level][j+(1<<level)];
        end else begin
          shift_stage[level+1][j] = '0;
        end
      end
    end
  end

  assign shifted = shift_stage[SHIFT_W];

  always_comb begin
    for (int j = 0; j < WORD_SLOTS; j++) begin
      if (arrive_reuse[j]) begin
        assembled[j] = shifted[j];
      end else if (i_sp_rvalid[j]) begin
        assembled[j] = i_sp_rdata[j];
      end else begin
        assembled[j] = hold_r[j];
      end
    end
  end

  // Register the window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_valid_r <= 1'b0;
    end else if (i_clear) begin
      win_valid_r <= 1'b0;
    end else begin
      win_valid_r <= arrive_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (arrive_valid) begin
      win_step_r <= arrive_step;
    end
    if (arrive_valid && !arrive_step.idle) begin
      window_r <= assembled;
    end
  end

  assign o_win_valid = win_valid_r;
  assign o_win_step = win_step_r;
  assign o_window = window_r;
  assign o_idle = (fifo_count_r == '0) & ~row_valid_r & ~req_valid_r & (lat_valid_r == '0) &
      ~win_valid_r;

`ifndef SYNTHESIS
  function automatic logic outside_rows(spad_addr_t plane_base, logic [15:0] row_pitch,
                                        logic [10:0] iy, logic wino, spad_addr_t addr);
    spad_addr_t first;
    logic [17:0] span;
    first = plane_base + spad_addr_t'(iy * row_pitch);
    span  = wino ? 18'(row_pitch) * 18'(WINO_ROWS) : 18'(row_pitch);
    return 18'(spad_addr_t'(addr - first)) >= span;
  endfunction

  // Check the step handshake
  property p_step_held;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_step_valid && !o_step_ready |=> i_step_valid && $stable(
        i_step
    );
  endproperty
  a_step_held :
  assert property (p_step_held);

  // Bound the step buffer
  property p_fifo_bounds;
    @(posedge i_clk) disable iff (!i_rst_n) fifo_count_r <= 2'(FIFO_DEPTH);
  endproperty
  a_fifo_bounds :
  assert property (p_fifo_bounds);

  // Reject FP16 and F(4x4) steps until their windows are built
  property p_supported_step;
    @(posedge i_clk) disable iff (!i_rst_n)
    fifo_push && !i_step.idle |-> !i_step.fp16 && i_step.mode inside {MODE_DIRECT, MODE_WINO2,
                                                                        MODE_DW, MODE_CONV1, MODE_MATMUL};
  endproperty
  a_supported_step :
  assert property (p_supported_step);

  property p_clear_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_clear |-> o_idle && !i_step_valid;
  endproperty
  a_clear_when_idle :
  assert property (p_clear_when_idle);

  for (genvar j = 0; j < WORD_SLOTS; j++) begin : g_lane_checks
    // Hold a request unchanged until it is granted
    property p_request_held;
      @(posedge i_clk) disable iff (!i_rst_n || i_clear)
      o_sp_valid[j] && !i_sp_gnt[j] |=> o_sp_valid[j] && $stable(
          o_sp_addr[j]
      );
    endproperty
    a_request_held :
    assert property (p_request_held);

    // Drop a granted request unless the next step takes the lane
    property p_granted_once;
      @(posedge i_clk) disable iff (!i_rst_n || i_clear)
      o_sp_valid[j] && i_sp_gnt[j] && !row_advance |=> !o_sp_valid[j];
    endproperty
    a_granted_once :
    assert property (p_granted_once);

    // Expect read data once per grant at the fixed latency
    property p_read_latency;
      @(posedge i_clk) disable iff (!i_rst_n || i_clear) i_sp_rvalid[j] == $past(
          o_sp_valid[j] && i_sp_gnt[j], SPAD_RD_LAT
      );
    endproperty
    a_read_latency :
    assert property (p_read_latency);

    // Keep reads inside the rows of the step's plane
    property p_inside_rows;
      @(posedge i_clk) disable iff (!i_rst_n) o_sp_valid[j] |-> !outside_rows(
          req_step_r.plane_base,
          req_step_r.row_pitch,
          req_step_r.iy,
          req_step_r.mode == MODE_WINO2,
          o_sp_addr[j]
      );
    endproperty
    a_inside_rows :
    assert property (p_inside_rows);
  end
`endif

endmodule
