// Post-processing types

package pnp_vpu_pkg;
  import pnp_pkg::*;

  localparam int unsigned CTXS = 2;
  localparam int unsigned WORDS = 2;
  localparam int unsigned CORR_W = 35;
  localparam int unsigned X_W = 13;
  localparam int unsigned Y_W = 11;

  // Per-lane parameters of one context
  typedef logic [LANES-1:0][31:0] lane_words_t;
  // Requantization shift as the lane takes it: the first step's amount, and
  // whether the last step rounds
  typedef struct packed {
    logic round;
    logic [5:0] amount;
  } req_shift_t;

  typedef req_shift_t [LANES-1:0] lane_shifts_t;
  typedef logic [LANES-1:0][CORR_W-1:0] lane_corrs_t;

  // Beat as it leaves the beat queue
  typedef struct packed {
    acc_t [DRAIN_PX-1:0][LANES-1:0] data;
    logic [X_W-1:0] x;
    logic [Y_W-1:0] y;
    logic quad;
    logic last;
    logic ctx;
  } beat_t;

endpackage
