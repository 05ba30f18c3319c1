// DMA store realigner and burst staging

// verilator lint_off PINCONNECTEMPTY
// Queue status outputs that a queue's user does not need are left open

module pnp_dma_stalign
  import pnp_pkg::*;
  import pnp_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_row_valid,
    input st_align_row_t i_row,
    output logic o_row_pop,
    input logic i_src_valid,
    input logic [AXI_DW-1:0] i_src_data,
    output logic o_src_pop,
    input logic i_abort,
    input logic i_drop_valid,
    input idx_t i_drop_idx,
    input idx_t i_cons_idx,
    input idx_t i_ring_mask,
    input logic i_slot_avail,
    input logic [2:0] i_slot_id,
    output logic o_slot_take,
    output logic o_stage_we,
    output logic [6:0] o_stage_addr,
    output logic [AXI_DW+AXI_SW-1:0] o_stage_data,
    output logic o_aw_push,
    output aw_entry_t o_aw_entry,
    input logic i_aw_full,
    output logic o_spw_valid,
    output logic [1:0] o_spw_en,
    output spad_addr_t [1:0] o_spw_addr,
    output spad_word_t [1:0] o_spw_data,
    input logic i_spw_ready,
    output logic o_read_done_valid,
    output slot_e o_read_done_slot,
    output logic o_idle
);

  localparam int unsigned BEAT_W = $clog2(BURST_MAX);

  typedef struct packed {
    logic [AXI_DW-1:0] data;
    logic emit;
    logic write;
    logic task_last;
    logic spad_dst;
    idx_t desc_idx;
    tag_t tag;
    logic [OFFSET_W:0] shift;
    logic [OFFSET_W-1:0] strb_lo;
    logic [OFFSET_W:0] strb_hi;
    logic burst_first;
    logic burst_last;
    logic [AXI_AW-OFFSET_W-1:0] beat_addr;
    logic [AXI_SW-1:0] strb;
  } token_t;

  elems_t elem_r;
  logic b_valid_r;
  token_t b_r;
  logic [AXI_DW-1:0] prev_r;
  logic c_valid;
  // verilator lint_off UNUSEDSIGNAL
  // The write stage uses only part of each token
  token_t c_r;
  // verilator lint_on UNUSEDSIGNAL
  token_t c_in;
  logic c_full;
  logic c_empty;
  logic c_staged_r;
  logic c_aw_done_r;
  logic c_marker_done_r;
  logic c_spw_done_r;
  logic [2:0] burst_slot_r;
  logic [BEAT_W-1:0] burst_beat_r;
  addr_t burst_addr_r;
  logic read_done_valid_r;
  slot_e read_done_slot_r;

  logic elem_real;
  logic row_end;
  logic a_go;
  token_t a_elem;
  elems_t beat_index;
  logic signed [BYTE_W+1:0] remaining;
  logic [AXI_AW-OFFSET_W-1:0] beat_addr;
  logic b_go;
  logic b_free;
  logic b_dropped;
  logic [AXI_DW-1:0] shifted;
  logic [AXI_SW-1:0] strb;
  logic [AXI_DW-1:0] masked;
  logic c_done;
  logic need_stage;
  logic need_aw;
  logic need_marker;
  logic need_spw;
  logic stage_now;
  logic aw_now;
  logic marker_now;
  logic [2:0] stage_slot;
  logic [1:0] word_en;

  // Stage A, destination beats
  assign elem_real = !i_row.skip && (elem_r != '0) && ((elem_r - 1'b1) < i_row.chunks);
  assign row_end = i_row.skip || (elem_r == i_row.elems);
  assign a_go = i_row_valid && (!elem_real || i_src_valid) && b_free;
  assign o_row_pop = a_go && row_end;
  assign o_src_pop = a_go && elem_real;
  assign beat_index = elem_r - 1'b1;
  assign beat_addr = i_row.dst[AXI_AW-1:OFFSET_W] + (AXI_AW - OFFSET_W)'(beat_index);

  // Bytes still due
  assign remaining = (BYTE_W + 2)'(i_row.length) + (BYTE_W + 2)'(i_row.dst[OFFSET_W-1:0]) -
      (BYTE_W + 2)'({beat_index, OFFSET_W'(0)});

  always_comb begin
    a_elem.data = i_src_data;
    a_elem.emit = !i_row.skip && (elem_r != '0);
    a_elem.write = 1'b0;
    a_elem.task_last = i_row.last && row_end;
    a_elem.spad_dst = i_row.spad_dst;
    a_elem.desc_idx = i_row.desc_idx;
    a_elem.tag = i_row.tag;
    a_elem.shift = i_row.shift;
    a_elem.strb_lo = (beat_index == '0) ? i_row.dst[OFFSET_W-1:0] : OFFSET_W'(0);
    a_elem.strb_hi = (remaining > (BYTE_W + 2)'(AXI_SW)) ? (OFFSET_W + 1)'(AXI_SW) : (OFFSET_W + 1)'(remaining);
    a_elem.burst_first = (beat_index == '0) || (beat_addr[BEAT_W-1:0] == '0);
    a_elem.burst_last = (elem_r == i_row.elems) || (beat_addr[BEAT_W-1:0] == '1);
    a_elem.beat_addr = beat_addr;
    a_elem.strb = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      elem_r <= '0;
    end else if (a_go) begin
      elem_r <= row_end ? '0 : elem_r + 1'b1;
    end
  end

  // Complete the source read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_done_valid_r <= 1'b0;
    end else begin
      read_done_valid_r <= a_go && row_end && i_row.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_go && row_end && i_row.last) begin
      read_done_slot_r <= i_row.slot;
    end
  end

  // Stage B, shift and strobes
  assign b_go = b_valid_r && (!(b_r.emit || b_r.task_last) || !c_full);
  assign b_free = !b_valid_r || b_go;
  assign shifted = window(b_r.data, prev_r, b_r.shift);
  assign b_dropped = i_abort || (i_drop_valid && age_ge(
      b_r.desc_idx, i_drop_idx, i_cons_idx, i_ring_mask
  ));

  always_comb begin
    for (int i = 0; i < AXI_SW; i++) begin
      strb[i] = ((OFFSET_W + 1)'(i) >= {1'b0, b_r.strb_lo}) && ((OFFSET_W + 1)'(i) < b_r.strb_hi);
      masked[i*8+:8] = strb[i] ? shifted[i*8+:8] : 8'h00;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else if (b_free) begin
      b_valid_r <= a_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_go) begin
      b_r <= a_elem;
    end
    if (b_go) begin
      prev_r <= b_r.data;
    end
  end

  // Stage C, stage and queue
  assign need_stage = c_valid && c_r.emit && !c_r.spad_dst && !c_staged_r;
  assign need_spw = c_valid && c_r.write && c_r.spad_dst && !c_spw_done_r;
  assign need_aw = c_valid && c_r.emit && !c_r.spad_dst && c_r.burst_last && !c_aw_done_r;
  assign need_marker = c_valid && c_r.task_last && !c_marker_done_r;
  assign stage_now = need_stage && (!c_r.burst_first || i_slot_avail);
  assign aw_now = need_aw && (!need_stage || stage_now) && !i_aw_full;
  assign marker_now = need_marker && !need_stage && !need_aw && !need_spw && !i_aw_full;
  assign c_done = c_valid && !(need_stage && !stage_now) && !(need_aw && !aw_now) &&
      !(need_spw && !i_spw_ready) && !(need_marker && !marker_now);
  assign c_valid = !c_empty;
  assign stage_slot = c_r.burst_first ? i_slot_id : burst_slot_r;

  // Progress of the head entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_staged_r <= 1'b0;
      c_aw_done_r <= 1'b0;
      c_marker_done_r <= 1'b0;
      c_spw_done_r <= 1'b0;
    end else if (c_done) begin
      c_staged_r <= 1'b0;
      c_aw_done_r <= 1'b0;
      c_marker_done_r <= 1'b0;
      c_spw_done_r <= 1'b0;
    end else begin
      c_staged_r <= c_staged_r || stage_now;
      c_aw_done_r <= c_aw_done_r || aw_now;
      c_marker_done_r <= c_marker_done_r || marker_now;
      c_spw_done_r <= c_spw_done_r || (need_spw && i_spw_ready);
    end
  end

  always_comb begin
    c_in = b_r;
    c_in.data = masked;
    c_in.write = b_r.emit && !b_dropped;
    c_in.strb = strb;
  end

  // Two entries keep the grants off the path back into the pipeline
  pnp_fifo #(
      .WIDTH($bits(token_t)),
      .DEPTH(2)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (b_go && (b_r.emit || b_r.task_last)),
      .i_data (c_in),
      .i_pop  (c_done),
      .o_data (c_r),
      .o_empty(c_empty),
      .o_full (c_full),
      .o_count()
  );

  // Burst being staged
  always_ff @(posedge i_clk) begin
    if (stage_now) begin
      if (c_r.burst_first) begin
        burst_slot_r <= i_slot_id;
        burst_beat_r <= BEAT_W'(1);
        burst_addr_r <= {c_r.beat_addr, OFFSET_W'(0)};
      end else begin
        burst_beat_r <= burst_beat_r + 1'b1;
      end
    end
  end

  assign o_slot_take  = stage_now && c_r.burst_first;
  assign o_stage_we   = stage_now;
  assign o_stage_addr = {stage_slot, c_r.burst_first ? BEAT_W'(0) : burst_beat_r};
  assign o_stage_data = {c_r.strb, c_r.data};

  always_comb begin
    o_aw_entry.marker = !aw_now;
    o_aw_entry.slot = (need_stage && c_r.burst_first) ? i_slot_id : burst_slot_r;
    o_aw_entry.addr   = (need_stage && c_r.burst_first) ? {c_r.beat_addr, OFFSET_W'(0)} : burst_addr_r;
    if (need_stage) begin
      o_aw_entry.len = c_r.burst_first ? BEAT_W'(0) : burst_beat_r;
    end else begin
      o_aw_entry.len = burst_beat_r - 1'b1;
    end
    o_aw_entry.desc_idx = c_r.desc_idx;
    o_aw_entry.tag = c_r.tag;
  end
  assign o_aw_push = aw_now || marker_now;

  // Write whole words
  assign word_en[0] = |c_r.strb[AXI_SW/2-1:0];
  assign word_en[1] = |c_r.strb[AXI_SW-1:AXI_SW/2];
  assign o_spw_valid = need_spw;
  assign o_spw_en = word_en;
  assign o_spw_addr[0] = {c_r.beat_addr[SPAD_AW-2:0], 1'b0};
  assign o_spw_addr[1] = {c_r.beat_addr[SPAD_AW-2:0], 1'b1};
  assign o_spw_data[0] = c_r.data[SPAD_WW-1:0];
  assign o_spw_data[1] = c_r.data[AXI_DW-1:SPAD_WW];

  assign o_read_done_valid = read_done_valid_r;
  assign o_read_done_slot = read_done_slot_r;
  assign o_idle = !i_row_valid && !b_valid_r && c_empty && (elem_r == '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_spw_valid && !i_spw_ready |=>
                   o_spw_valid && $stable(
      o_spw_addr
  ) && $stable(
      o_spw_data
  ) && $stable(
      o_spw_en
  ))
  else $error("pnp_dma_stalign: scratchpad write changed while waiting");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_aw_push |-> !i_aw_full)
  else $error("pnp_dma_stalign: push into a full burst queue");

endmodule

// verilator lint_on PINCONNECTEMPTY
