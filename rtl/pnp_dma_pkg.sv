// DMA internal types

package pnp_dma_pkg;
  import pnp_pkg::*;

  // Beat offset and page widths
  localparam int unsigned OFFSET_W = $clog2(AXI_SW);
  localparam int unsigned PAGE_W = 12;

  // Row byte and beat widths
  localparam int unsigned BYTE_W = 22;
  localparam int unsigned UNIT_W = 19;
  localparam int unsigned ELEMS_W = 18;
  localparam int unsigned TAG_W = 2;
  localparam int unsigned STORES = 1 << TAG_W;

  typedef logic [BYTE_W-1:0] bytes_t;
  typedef logic [UNIT_W-1:0] units_t;
  typedef logic [ELEMS_W-1:0] elems_t;
  typedef logic [TAG_W-1:0] tag_t;

  // Walker row
  typedef struct packed {
    dma_task_t work;
    tag_t tag;
    addr_t ext_row;
    spad_addr_t sp_row;
    logic in_image;
    logic plane_last;
    logic last;
  } row_t;

  // Beat address and burst sharing
  localparam int unsigned BEAT_AW = AXI_AW - OFFSET_W;
  localparam int unsigned BLOCK_BEATS_W = 4;
  localparam int unsigned GAP_BEATS = 2;
  localparam int unsigned MERGE_ROWS = 16;

  typedef logic [BEAT_AW-1:0] beat_addr_t;

  // Load row for the burst generator
  // A joining row continues the open burst. A marker carries no beats and closes it.
  typedef struct packed {
    beat_addr_t beat;
    elems_t beats;
    idx_t desc_idx;
    logic spad_src;
    logic joins;
    logic close;
    logic marker;
  } ld_burst_row_t;

  // Realigner load task
  typedef struct packed {
    task_kind_e kind;
    logic spad_src;
    slot_e slot;
    idx_t desc_idx;
    units_t pre_units;
    units_t end_units;
    bytes_t first_byte;
    bytes_t last_byte;
    elems_t elems;
    elems_t row_words;
    region_t sp;
    logic [WBUF_AW-1:0] lin_dst;
    logic [7:0] pad_byte;
  } ld_align_task_t;

  // Load row for the realigner
  // A row that shares a burst with the row before drops gap beats first, or takes its
  // first beat from that row (reuse).
  typedef struct packed {
    logic skip;
    logic plane_last;
    logic last;
    logic has_data;
    logic reuse;
    logic [1:0] gap;
    logic [OFFSET_W-1:0] shift;
  } ld_align_row_t;

  // Store row for the reader
  typedef struct packed {
    spad_addr_t sp_row;
    elems_t chunks;
    elems_t row_words;
  } st_read_row_t;

  // Store row for the realigner
  // Element e holds source chunk e - 1 and, above zero, emits destination beat e - 1.
  typedef struct packed {
    logic skip;
    logic spad_dst;
    logic last;
    slot_e slot;
    idx_t desc_idx;
    tag_t tag;
    logic [OFFSET_W:0] shift;
    addr_t dst;
    bytes_t length;
    elems_t elems;
    elems_t chunks;
  } st_align_row_t;

  // Staged burst or task marker
  typedef struct packed {
    logic marker;
    logic [2:0] slot;
    addr_t addr;
    logic [3:0] len;
    idx_t desc_idx;
    tag_t tag;
  } aw_entry_t;

  // Error event
  typedef struct packed {
    err_code_e code;
    idx_t idx;
    addr_t addr;
  } err_t;

  // Ring age: a is not older than b
  function automatic logic age_ge(input idx_t a, input idx_t b, input idx_t cons, input idx_t mask);
    return ((a - cons) & mask) >= ((b - cons) & mask);
  endfunction

  // Bytes [shift, shift + 32) of {high, low}, shift 0 to 32
  function automatic logic [AXI_DW-1:0] window(
      input logic [AXI_DW-1:0] high, input logic [AXI_DW-1:0] low, input logic [OFFSET_W:0] shift);
    // verilator lint_off UNUSEDSIGNAL
    logic [2*AXI_DW-1:0] both;
    // verilator lint_on UNUSEDSIGNAL
    both = {high, low} >> (shift * 8);
    // The upper half is shifted out by construction
    return both[AXI_DW-1:0];
  endfunction

endpackage
