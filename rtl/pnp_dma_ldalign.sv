// DMA load realigner

// verilator lint_off PINCONNECTEMPTY
// Queue status outputs that a queue's user does not need are left open

module pnp_dma_ldalign
  import pnp_pkg::*;
  import pnp_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_row_valid,
    input ld_align_row_t i_row,
    output logic o_row_pop,
    input ld_align_task_t i_task,
    output logic o_task_pop,
    input logic i_beat_valid,
    input logic [AXI_DW-1:0] i_beat_data,
    output logic o_beat_pop,
    input logic i_src_valid,
    input logic [AXI_DW-1:0] i_src_data,
    output logic o_src_pop,
    input logic i_abort,
    input logic i_drop_valid,
    input idx_t i_drop_idx,
    input idx_t i_cons_idx,
    input idx_t i_ring_mask,
    output logic o_spw_valid,
    output logic [1:0] o_spw_en,
    output spad_addr_t [1:0] o_spw_addr,
    output spad_word_t [1:0] o_spw_data,
    input logic i_spw_ready,
    output logic o_wbw_valid,
    output wbuf_addr_t o_wbw_addr,
    output wbuf_word_t o_wbw_data,
    output logic o_pbw_valid,
    output pbuf_addr_t o_pbw_addr,
    output pbuf_word_t o_pbw_data,
    output logic o_done_valid,
    output slot_e o_done_slot,
    output logic o_idle
);

  localparam int unsigned UNITS = AXI_SW / 8;
  localparam int unsigned SOURCES = 2;

  typedef struct packed {
    logic emit;
    logic write;
    logic task_last;
    task_kind_e kind;
    slot_e slot;
    idx_t desc_idx;
    logic [OFFSET_W-1:0] shift;
    logic [UNITS-1:0] unit_real;
    logic [1:0] word_en;
    spad_addr_t sp_addr;
    logic [WBUF_AW-1:0] lin_addr;
    logic [7:0] pad_byte;
  } chunk_t;

  typedef struct packed {
    logic [AXI_DW-1:0] data;
    chunk_t chunk;
  } token_t;

  // Source beats
  // Each source holds one beat, so that a row can take two beats in its first chunk
  // without a cycle of its own.
  logic [SOURCES-1:0] src_valid;
  logic [SOURCES-1:0][AXI_DW-1:0] src_data;
  logic [SOURCES-1:0] src_pop;
  logic [SOURCES-1:0] hold_valid_r;
  logic [SOURCES-1:0][AXI_DW-1:0] hold_r;
  logic [1:0] take_count;
  logic avail_one;
  logic avail_two;
  logic [AXI_DW-1:0] first_beat;
  logic [AXI_DW-1:0] second_beat;
  logic [AXI_DW-1:0] last_beat_r;
  logic [AXI_DW-1:0] high_r;

  // Row in hand
  typedef struct packed {
    logic skip;
    logic last;
    logic has_data;
    logic reuse;
    logic [1:0] gap;
    logic [OFFSET_W-1:0] shift;
    elems_t real_first;
    elems_t real_last;
    spad_addr_t sp_row;
  } row_info_t;

  logic row_valid_r;
  row_info_t row_r;
  // verilator lint_off UNUSEDSIGNAL
  // The beat range and region fields serve only the row load
  ld_align_task_t task_r;
  // verilator lint_on UNUSEDSIGNAL
  logic next_first_r;
  logic prev_plane_last_r;
  spad_addr_t sp_plane_r;
  spad_addr_t sp_prev_r;
  logic row_load;
  logic row_pop;
  spad_addr_t sp_next;
  spad_addr_t sp_plane_next;
  bytes_t first_sum;
  bytes_t last_sum;

  elems_t chunk_r;
  logic gap_done_r;
  logic b_valid_r;
  chunk_t b_r;
  logic [AXI_DW-1:0] b_low_r;
  logic [AXI_DW-1:0] b_high_r;
  logic c_valid;
  // verilator lint_off UNUSEDSIGNAL
  // The write stage uses only part of each token
  token_t c_r;
  // verilator lint_on UNUSEDSIGNAL
  token_t c_in;
  logic done_valid_r;
  slot_e done_slot_r;

  logic source;
  logic discard;
  logic real_low;
  logic real_high;
  logic need_low;
  logic reuse_low;
  logic reuse_high;
  logic take_low;
  logic take_high;
  logic src_ok;
  logic row_end;
  logic a_go;
  logic a_chunk;
  logic b_go;
  logic b_free;
  logic b_to_c;
  logic c_full;
  logic c_empty;
  logic c_done;
  logic b_dropped;
  logic c_spad;
  elems_t chunk_next;
  units_t unit_first;
  chunk_t a_chunk_info;
  logic [AXI_DW-1:0] a_low;
  logic [AXI_DW-1:0] a_high;
  logic [AXI_DW-1:0] shifted;
  logic [AXI_DW-1:0] padded;

  // Take the next row
  assign row_load   = i_row_valid && (!row_valid_r || row_pop);
  assign o_row_pop  = row_load;
  assign o_task_pop = row_load && i_row.last;

  always_comb begin
    if (next_first_r) begin
      sp_plane_next = i_task.sp.base;
      sp_next = i_task.sp.base;
    end else if (prev_plane_last_r) begin
      sp_plane_next = sp_plane_r + i_task.sp.plane_pitch;
      sp_next = sp_plane_r + i_task.sp.plane_pitch;
    end else begin
      sp_plane_next = sp_plane_r;
      sp_next = sp_prev_r + i_task.sp.row_pitch;
    end
  end

  assign first_sum = i_task.first_byte + BYTE_W'(i_row.shift);
  assign last_sum  = i_task.last_byte + BYTE_W'(i_row.shift);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_valid_r  <= 1'b0;
      next_first_r <= 1'b1;
    end else begin
      if (row_load) begin
        row_valid_r  <= 1'b1;
        next_first_r <= i_row.last;
      end else if (row_pop) begin
        row_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (row_load) begin
      row_r.skip <= i_row.skip;
      row_r.last <= i_row.last;
      row_r.has_data <= i_row.has_data;
      row_r.reuse <= i_row.reuse;
      row_r.gap <= i_row.gap;
      row_r.shift <= i_row.shift;
      row_r.real_first <= ELEMS_W'(first_sum >> OFFSET_W);
      row_r.real_last <= ELEMS_W'(last_sum >> OFFSET_W);
      row_r.sp_row <= sp_next;
      task_r <= i_task;
      prev_plane_last_r <= i_row.plane_last;
      sp_plane_r <= sp_plane_next;
      sp_prev_r <= sp_next;
    end
  end

  // Present the source's two beats
  assign src_valid = {i_src_valid, i_beat_valid};
  assign src_data = {i_src_data, i_beat_data};
  assign source = task_r.spad_src;
  assign avail_one = hold_valid_r[source] || src_valid[source];
  assign avail_two = hold_valid_r[source] && src_valid[source];
  assign first_beat = hold_valid_r[source] ? hold_r[source] : src_data[source];
  assign second_beat = src_data[source];

  // Stage A, chunks
  assign chunk_next = chunk_r + 1'b1;
  assign discard = (row_r.gap != '0) && !gap_done_r;
  assign real_low = row_r.has_data && (chunk_r >= row_r.real_first) && (chunk_r <= row_r.real_last);
  assign real_high = row_r.has_data && (chunk_next >= row_r.real_first) &&
      (chunk_next <= row_r.real_last);
  assign need_low = (chunk_r == '0) && real_low;
  assign reuse_low = row_r.reuse && (row_r.real_first == '0);
  assign reuse_high = row_r.reuse && (chunk_next == row_r.real_first);
  assign take_low = need_low && !reuse_low;
  assign take_high = real_high && !reuse_high;

  always_comb begin
    if (discard) begin
      take_count = row_r.gap;
    end else begin
      take_count = 2'(take_low) + 2'(take_high);
    end
  end

  assign src_ok = (take_count == 2'd0) || ((take_count == 2'd1) && avail_one) ||
      ((take_count == 2'd2) && avail_two);
  assign row_end = row_r.skip || (task_r.elems == '0) || (chunk_next == task_r.elems);
  assign a_go = row_valid_r && src_ok && (discard || b_free);
  assign a_chunk = a_go && !discard;
  assign row_pop = a_chunk && row_end;
  assign unit_first = UNIT_W'({chunk_r, 2'b00});

  // Build chunk c from elements c and c + 1
  // Element c of a later chunk is the high beat of the chunk before.
  always_comb begin
    if (chunk_r != '0) begin
      a_low = high_r;
    end else if (reuse_low) begin
      a_low = last_beat_r;
    end else begin
      a_low = first_beat;
    end
    if (reuse_high) begin
      a_high = last_beat_r;
    end else if (take_low) begin
      a_high = second_beat;
    end else begin
      a_high = first_beat;
    end
  end

  always_comb begin
    a_chunk_info.emit = !row_r.skip && (task_r.elems != '0);
    a_chunk_info.write = 1'b0;
    a_chunk_info.task_last = row_r.last && row_end;
    a_chunk_info.kind = task_r.kind;
    a_chunk_info.slot = task_r.slot;
    a_chunk_info.desc_idx = task_r.desc_idx;
    a_chunk_info.shift = row_r.shift;
    for (int u = 0; u < UNITS; u++) begin
      a_chunk_info.unit_real[u] = elem_real_unit(unit_first + UNIT_W'(u), task_r.pre_units,
                                                 task_r.end_units, row_r.has_data);
    end
    a_chunk_info.word_en[0] = ({chunk_r, 1'b0} < {1'b0, task_r.row_words});
    a_chunk_info.word_en[1] = ({chunk_r, 1'b1} < {1'b0, task_r.row_words});
    a_chunk_info.sp_addr = row_r.sp_row + SPAD_AW'({chunk_r, 1'b0});
    a_chunk_info.lin_addr = task_r.lin_dst + WBUF_AW'(chunk_r);
    a_chunk_info.pad_byte = task_r.pad_byte;
  end

  function automatic logic elem_real_unit(input units_t unit, input units_t first,
                                          input units_t last, input logic has_data);
    return has_data && (unit >= first) && (unit < last);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chunk_r <= '0;
      gap_done_r <= 1'b0;
    end else if (a_go) begin
      if (discard) begin
        gap_done_r <= 1'b1;
      end else if (row_end) begin
        chunk_r <= '0;
        gap_done_r <= 1'b0;
      end else begin
        chunk_r <= chunk_next;
      end
    end
  end

  // Keep carried-over beats
  always_ff @(posedge i_clk) begin
    if (a_chunk) begin
      high_r <= a_high;
      if (real_high) begin
        last_beat_r <= a_high;
      end else if (need_low) begin
        last_beat_r <= a_low;
      end
    end
  end

  // Take held beats first
  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      if (a_go && (source == 1'(s)) && (take_count != 2'd0)) begin
        src_pop[s] = hold_valid_r[s] ? ((take_count == 2'd2) || src_valid[s]) : 1'b1;
      end else begin
        src_pop[s] = !hold_valid_r[s] && src_valid[s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= '0;
    end else begin
      for (int s = 0; s < SOURCES; s++) begin
        if (a_go && (source == 1'(s)) && (take_count != 2'd0)) begin
          hold_valid_r[s] <= hold_valid_r[s] && (take_count == 2'd1) && src_valid[s];
        end else if (src_valid[s]) begin
          hold_valid_r[s] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SOURCES; s++) begin
      if (src_pop[s]) begin
        hold_r[s] <= src_data[s];
      end
    end
  end

  assign o_beat_pop = src_pop[0];
  assign o_src_pop = src_pop[1];

  // Stage B, shift and pad
  assign b_to_c = b_r.emit || b_r.task_last;
  assign b_go = b_valid_r && (!b_to_c || !c_full);
  assign b_free = !b_valid_r || b_go;
  assign shifted = window(b_high_r, b_low_r, {1'b0, b_r.shift});

  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      padded[u*64+:64] = b_r.unit_real[u] ? shifted[u*64+:64] : {8{b_r.pad_byte}};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else if (b_free) begin
      b_valid_r <= a_chunk;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_chunk) begin
      b_r <= a_chunk_info;
      b_low_r <= a_low;
      b_high_r <= a_high;
    end
  end

  // Stage C, write the chunk
  // A write is decided on entry and held, so a request that waits for its grant never changes.
  assign b_dropped = i_abort || (i_drop_valid && age_ge(
      b_r.desc_idx, i_drop_idx, i_cons_idx, i_ring_mask
  ));
  assign c_spad = c_valid && c_r.chunk.write && (c_r.chunk.kind == TASK_LOAD_ACT);
  assign c_done = c_valid && (!c_spad || i_spw_ready);
  assign c_valid = !c_empty;

  always_comb begin
    c_in.chunk = b_r;
    c_in.chunk.write = b_r.emit && !b_dropped;
    c_in.data = padded;
  end

  // Two entries keep the grant off the path back into the pipeline
  pnp_fifo #(
      .WIDTH($bits(token_t)),
      .DEPTH(2)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (b_go && b_to_c),
      .i_data (c_in),
      .i_pop  (c_done),
      .o_data (c_r),
      .o_empty(c_empty),
      .o_full (c_full),
      .o_count()
  );

  assign o_spw_valid = c_spad;
  assign o_spw_en = c_r.chunk.word_en;
  assign o_spw_addr[0] = c_r.chunk.sp_addr;
  assign o_spw_addr[1] = c_r.chunk.sp_addr + 1'b1;
  assign o_spw_data[0] = c_r.data[SPAD_WW-1:0];
  assign o_spw_data[1] = c_r.data[AXI_DW-1:SPAD_WW];

  assign o_wbw_valid = c_valid && c_r.chunk.write && (c_r.chunk.kind == TASK_LOAD_WGT);
  assign o_wbw_addr = c_r.chunk.lin_addr;
  assign o_wbw_data = c_r.data;
  assign o_pbw_valid = c_valid && c_r.chunk.write && (c_r.chunk.kind == TASK_LOAD_PAR);
  assign o_pbw_addr = c_r.chunk.lin_addr[PBUF_AW-1:0];
  assign o_pbw_data = c_r.data;

  // Complete after the last write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
    end else begin
      done_valid_r <= c_done && c_r.chunk.task_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_done && c_r.chunk.task_last) begin
      done_slot_r <= c_r.chunk.slot;
    end
  end

  assign o_done_valid = done_valid_r;
  assign o_done_slot = done_slot_r;
  assign o_idle = !i_row_valid && !row_valid_r && !b_valid_r && c_empty && (chunk_r == '0) && !gap_done_r &&
      (hold_valid_r == '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_spw_valid && !i_spw_ready |=>
                   o_spw_valid && $stable(
      o_spw_addr
  ) && $stable(
      o_spw_data
  ) && $stable(
      o_spw_en
  ))
  else $error("pnp_dma_ldalign: scratchpad write changed while waiting");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_spw_valid |-> o_spw_en != 2'b00)
  else $error("pnp_dma_ldalign: scratchpad write with no word");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_valid_r && row_r.reuse |->
                   row_r.has_data && !task_r.spad_src)
  else $error("pnp_dma_ldalign: reused beat outside a burst from memory");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_idle |-> !i_beat_valid)
  else $error("pnp_dma_ldalign: read beat left over with no row to take it");

endmodule

// verilator lint_on PINCONNECTEMPTY
