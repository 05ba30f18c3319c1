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

  typedef struct packed {
    logic [AXI_DW-1:0] data;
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
  } token_t;

  elems_t elem_r;
  elems_t chunk_r;
  logic b_valid_r;
  token_t b_r;
  logic [AXI_DW-1:0] prev_r;
  logic c_valid;
  // verilator lint_off UNUSEDSIGNAL
  // The write stage uses only part of each token
  token_t c_r;
  // verilator lint_on UNUSEDSIGNAL
  token_t c_in;
  logic done_valid_r;
  slot_e done_slot_r;

  logic elem_real;
  logic src_ok;
  logic row_end;
  logic a_go;
  logic b_go;
  logic b_free;
  logic b_to_c;
  logic c_full;
  logic c_empty;
  logic c_done;
  logic b_dropped;
  logic c_spad;
  elems_t chunk;
  units_t unit_first;
  token_t a_elem;
  logic [AXI_DW-1:0] shifted;
  logic [AXI_DW-1:0] padded;

  // Stage A: one element a cycle
  assign elem_real = !i_row.skip && i_row.has_data && (elem_r >= i_row.real_first) &&
      (elem_r <= i_row.real_last);
  assign src_ok = !elem_real || (i_task.spad_src ? i_src_valid : i_beat_valid);
  assign row_end = i_row.skip || (elem_r == i_task.elems);
  assign a_go = i_row_valid && src_ok && b_free;
  assign o_row_pop = a_go && row_end;
  assign o_task_pop = a_go && row_end && i_row.last;
  assign o_beat_pop = a_go && elem_real && !i_task.spad_src;
  assign o_src_pop = a_go && elem_real && i_task.spad_src;
  assign chunk = chunk_r;
  assign unit_first = UNIT_W'({chunk, 2'b00});

  always_comb begin
    a_elem.data = i_task.spad_src ? i_src_data : i_beat_data;
    a_elem.emit = !i_row.skip && (elem_r != '0);
    a_elem.write = 1'b0;
    a_elem.task_last = i_row.last && row_end;
    a_elem.kind = i_task.kind;
    a_elem.slot = i_task.slot;
    a_elem.desc_idx = i_task.desc_idx;
    a_elem.shift = i_row.shift;
    for (int u = 0; u < UNITS; u++) begin
      a_elem.unit_real[u] = elem_real_unit(unit_first + UNIT_W'(u), i_task.pre_units,
                                           i_task.end_units, i_row.has_data);
    end
    a_elem.word_en[0] = ({chunk, 1'b0} < {1'b0, i_task.row_words});
    a_elem.word_en[1] = ({chunk, 1'b1} < {1'b0, i_task.row_words});
    a_elem.sp_addr = i_row.sp_row + SPAD_AW'({chunk, 1'b0});
    a_elem.lin_addr = i_task.lin_dst + WBUF_AW'(chunk);
    a_elem.pad_byte = i_task.pad_byte;
  end

  function automatic logic elem_real_unit(input units_t unit, input units_t first,
                                          input units_t last, input logic has_data);
    return has_data && (unit >= first) && (unit < last);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      elem_r  <= '0;
      chunk_r <= '1;
    end else if (a_go) begin
      elem_r  <= row_end ? '0 : elem_r + 1'b1;
      chunk_r <= row_end ? '1 : chunk_r + 1'b1;
    end
  end

  // Stage B: shift the two-beat window and insert padding
  assign b_to_c = b_r.emit || b_r.task_last;
  assign b_go = b_valid_r && (!b_to_c || !c_full);
  assign b_free = !b_valid_r || b_go;
  assign shifted = window(b_r.data, prev_r, {1'b0, b_r.shift});

  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      padded[u*64+:64] = b_r.unit_real[u] ? shifted[u*64+:64] : {8{b_r.pad_byte}};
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

  // Stage C: write the chunk. A write is decided on entry and then held, so a
  // request that waits for its grant never changes.
  assign b_dropped = i_abort || (i_drop_valid && age_ge(
      b_r.desc_idx, i_drop_idx, i_cons_idx, i_ring_mask
  ));
  assign c_spad = c_valid && c_r.write && (c_r.kind == TASK_LOAD_ACT);
  assign c_done = c_valid && (!c_spad || i_spw_ready);
  assign c_valid = !c_empty;

  always_comb begin
    c_in = b_r;
    c_in.data = padded;
    c_in.write = b_r.emit && !b_dropped;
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
  assign o_spw_en = c_r.word_en;
  assign o_spw_addr[0] = c_r.sp_addr;
  assign o_spw_addr[1] = c_r.sp_addr + 1'b1;
  assign o_spw_data[0] = c_r.data[SPAD_WW-1:0];
  assign o_spw_data[1] = c_r.data[AXI_DW-1:SPAD_WW];

  assign o_wbw_valid = c_valid && c_r.write && (c_r.kind == TASK_LOAD_WGT);
  assign o_wbw_addr = c_r.lin_addr;
  assign o_wbw_data = c_r.data;
  assign o_pbw_valid = c_valid && c_r.write && (c_r.kind == TASK_LOAD_PAR);
  assign o_pbw_addr = c_r.lin_addr[PBUF_AW-1:0];
  assign o_pbw_data = c_r.data;

  // Completion after the last write of a task
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
    end else begin
      done_valid_r <= c_done && c_r.task_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_done && c_r.task_last) begin
      done_slot_r <= c_r.slot;
    end
  end

  assign o_done_valid = done_valid_r;
  assign o_done_slot = done_slot_r;
  assign o_idle = !i_row_valid && !b_valid_r && c_empty && (elem_r == '0);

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

endmodule

// verilator lint_on PINCONNECTEMPTY
