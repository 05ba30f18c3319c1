// Accumulator types

package pnp_acc_pkg;
  import pnp_pkg::*;

  // Drain job queue
  localparam int unsigned JOBQ_DEPTH = 4;
  localparam int unsigned JOBQ_AW = $clog2(JOBQ_DEPTH);

  // Drain coordinates
  localparam int unsigned OX_W = 13;
  localparam int unsigned OY_W = 11;

  // Rows per F(4x4) round
  localparam int unsigned ROUND_ROWS = 16;

  // Output transform terms
  localparam int unsigned SLOTS_1D = 5;
  localparam int unsigned TERMS = SLOTS_1D * SLOTS_1D;
  localparam int unsigned SHIFT_W = 3;

  typedef acc_t [GROUPS-1:0][LANES-1:0] acc_row_t;

  // Drain form of a row
  typedef enum logic [2:0] {
    FORM_LINE    = 3'd0,
    FORM_QUAD    = 3'd1,
    FORM_FP_LINE = 3'd2,
    FORM_FP_F2   = 3'd3,
    FORM_FP_F4   = 3'd4,
    FORM_S2      = 3'd5,
    FORM_FP_S2   = 3'd6,
    FORM_SPARSE  = 3'd7
  } form_e;

  // Drained row
  typedef struct packed {
    acc_row_t data;
    logic [OX_W-1:0] ox;
    logic [OY_W-1:0] oy;
    form_e form;
    logic first;
    logic last;
    logic [JOBQ_AW-1:0] slot;
  } drow_t;

  // FP32 output beat
  typedef struct packed {
    logic [LANES-1:0][31:0] data;
    logic [OX_W-1:0] x;
    logic [OY_W-1:0] y;
    logic first;
    logic last;
    logic [JOBQ_AW-1:0] slot;
  } fbeat_t;

  // One side's coefficient
  typedef struct packed {
    logic valid;
    logic [1:0] shift;
    logic sign;
  } coef_t;

  // Coefficient of output a at slot u
  // Slot u reads Winograd index u + coef_offset(form, a).
  function automatic coef_t coef_side(input form_e form, input logic [1:0] a, input int u);
    coef_t c;
    c = '{valid: 1'b0, shift: 2'd0, sign: 1'b0};
    case (form)
      FORM_FP_F4: begin
        case (a)
          2'd0: c = '{valid: u <= 4, shift: 2'd0, sign: 1'b0};
          2'd1: c = '{valid: u <= 3, shift: 2'(u / 2), sign: u % 2 == 1};
          2'd2: c = '{valid: u <= 3, shift: (u >= 2) ? 2'd2 : 2'd0, sign: 1'b0};
          default: begin
            c = '{valid: 1'b1, shift: (u == 2 || u == 3) ? 2'd3 : 2'd0, sign: u % 2 == 1};
          end
        endcase
      end
      FORM_FP_F2: begin
        c = '{valid: u <= 2, shift: 2'd0, sign: a[0] && u >= 1};
      end
      FORM_FP_S2: begin
        c = '{valid: (a == 2'd1) ? u <= 1 : u <= 2, shift: 2'd0, sign: a == 2'd1 && u == 1};
      end
      default: begin
        c = '{valid: u == 0, shift: 2'd0, sign: 1'b0};
      end
    endcase
    return c;
  endfunction

  function automatic logic coef_offset(input form_e form, input logic [1:0] a);
    case (form)
      FORM_FP_F4: return a != 2'd0;
      FORM_FP_F2: return a[0];
      FORM_FP_S2: return a != 2'd0;
      default: return 1'b0;
    endcase
  endfunction

  // Row address and metadata
  localparam int unsigned ROW_AW = $clog2(ACC_ROWS);
  localparam int unsigned META_W = OX_W + OY_W;

endpackage
