// Kernel transform types

package pnp_ktx_pkg;
  import pnp_pkg::*;

  // Raw pair block as read from the weight buffer, two words a cycle
  localparam int unsigned TAPS = 9;
  localparam int unsigned CHUNK_BYTES = 2 * WBUF_WW / 8;
  localparam int unsigned RAW_CHUNKS = 9;
  localparam int unsigned RAW_BYTES = RAW_CHUNKS * CHUNK_BYTES;
  localparam int unsigned CHUNK_W = $clog2(RAW_CHUNKS + 1);
  localparam int unsigned TROW_W = 10;

  typedef logic signed [7:0] weight_t;
  typedef weight_t [RAW_BYTES-1:0] raw_t;
  typedef logic signed [TROW_W-1:0] trow_t;
  typedef trow_t [LANES-1:0][LANES-1:0][2:0] trows_t;

  // Settings of one pass that the set builder and the sums need
  typedef struct packed {
    mode_e mode;
    logic [3:0] tap;
    logic [LANES-1:0] in_mask;
    logic sum_clear;
    logic sum_last;
    logic buffer;
  } pass_t;

  // Read cycles of one pair block
  function automatic logic [CHUNK_W-1:0] block_chunks(input mode_e mode);
    case (mode)
      MODE_CONV1, MODE_MATMUL: return CHUNK_W'(1);
      MODE_DW: return CHUNK_W'(2);
      default: return CHUNK_W'(RAW_CHUNKS);
    endcase
  endfunction

endpackage
