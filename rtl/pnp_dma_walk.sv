// DMA task row walker

module pnp_dma_walk
  import pnp_pkg::*;
  import pnp_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_task_valid,
    input dma_task_t i_task,
    input tag_t i_tag,
    output logic o_task_ready,
    output logic o_row_valid,
    output row_t o_row,
    input logic i_row_ready,
    output logic o_idle
);

  localparam int unsigned MUL_STEPS = DIM_W + 1;

  typedef enum logic [1:0] {
    MUL_IDLE = 2'd0,
    MUL_RUN  = 2'd1,
    MUL_DONE = 2'd2
  } mul_state_e;

  // First-row address stage
  mul_state_e mul_state_r;
  dma_task_t mul_task_r;
  tag_t mul_tag_r;
  logic [DIM_W:0] mul_factor_r;
  logic mul_negative_r;
  addr_t mul_cand_r;
  addr_t mul_acc_r;
  logic [$clog2(MUL_STEPS+2)-1:0] mul_step_r;

  // Walk stage
  logic walk_busy_r;
  dma_task_t walk_task_r;
  tag_t walk_tag_r;
  addr_t plane_base_r;
  addr_t row_base_r;
  spad_addr_t sp_plane_r;
  spad_addr_t sp_row_r;
  logic [10:0] plane_r;
  logic [DIM_W-1:0] row_r;
  logic signed [DIM_W+1:0] y_r;

  logic out_valid_r;
  row_t out_row_r;

  logic out_free;
  logic walk_linear;
  logic walk_last_row;
  logic walk_last_plane;
  logic walk_emit;
  logic walk_done;
  logic take_task;
  logic start_walk;
  logic [DIM_W:0] y_magnitude;
  logic signed [DIM_W+1:0] y_start;
  logic mul_partial;
  logic mul_sign;
  addr_t mul_add_a;
  addr_t mul_add_b;
  addr_t mul_sum;
  addr_t plane_next;
  addr_t row_next;

  assign out_free = !out_valid_r || i_row_ready;
  assign walk_linear = (walk_task_r.kind == TASK_LOAD_WGT) || (walk_task_r.kind == TASK_LOAD_PAR);
  assign walk_last_row = walk_linear || (row_r == walk_task_r.rows - 1'b1) ||
      (walk_task_r.rows == '0);
  assign walk_last_plane = walk_linear || (plane_r == walk_task_r.planes - 1'b1) ||
      (walk_task_r.planes == '0);
  assign walk_emit = walk_busy_r && out_free;
  assign walk_done = walk_emit && walk_last_row && walk_last_plane;
  assign start_walk = (mul_state_r == MUL_DONE) && (!walk_busy_r || walk_done);
  assign take_task = i_task_valid && ((mul_state_r == MUL_IDLE) || start_walk);
  assign o_task_ready = (mul_state_r == MUL_IDLE) || start_walk;

  // Pick the starting row
  assign y_start = ((i_task.kind == TASK_LOAD_WGT) || (i_task.kind == TASK_LOAD_PAR)) ?
      '0 : (DIM_W + 2)'(i_task.y0);
  assign y_magnitude = y_start[DIM_W+1] ? (DIM_W + 1)'(-y_start) : (DIM_W + 1)'(y_start);

  // Pick the operands of each step
  assign mul_partial = mul_step_r < ($bits(mul_step_r))'(MUL_STEPS);
  assign mul_sign = mul_step_r == ($bits(mul_step_r))'(MUL_STEPS);

  always_comb begin
    if (mul_partial) begin
      mul_add_a = mul_acc_r;
      mul_add_b = mul_factor_r[0] ? mul_cand_r : '0;
    end else if (mul_sign) begin
      mul_add_a = mul_negative_r ? ~mul_acc_r : mul_acc_r;
      mul_add_b = AXI_AW'(mul_negative_r);
    end else begin
      mul_add_a = mul_acc_r;
      mul_add_b = mul_task_r.ext_addr;
    end
  end

  // Share one adder between the partial products, the sign and the base.
  // Three adders behind a select missed the clock on this register.
  pnp_csel_add #(
      .WIDTH(AXI_AW),
      .LOW_W(AXI_AW / 2)
  ) u_mul_add (
      .i_clk(i_clk),
      .i_a  (mul_add_a),
      .i_b  (mul_add_b),
      .o_sum(mul_sum)
  );

  // Multiply by the row pitch
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_state_r <= MUL_IDLE;
      mul_step_r  <= '0;
    end else begin
      case (mul_state_r)
        MUL_IDLE: begin
          if (take_task) begin
            mul_state_r <= MUL_RUN;
            mul_step_r  <= '0;
          end
        end
        MUL_RUN: begin
          mul_step_r <= mul_step_r + 1'b1;
          if (mul_step_r == ($bits(mul_step_r))'(MUL_STEPS + 1)) begin
            mul_state_r <= MUL_DONE;
          end
        end
        default: begin
          if (start_walk) begin
            mul_state_r <= take_task ? MUL_RUN : MUL_IDLE;
            mul_step_r  <= '0;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_task) begin
      mul_task_r <= i_task;
      mul_tag_r <= i_tag;
      mul_factor_r <= y_magnitude;
      mul_negative_r <= y_start[DIM_W+1];
      mul_cand_r <= AXI_AW'(i_task.ext_row_pitch);
      mul_acc_r <= '0;
    end else if (mul_state_r == MUL_RUN) begin
      mul_acc_r <= mul_sum;
      if (mul_partial) begin
        mul_factor_r <= mul_factor_r >> 1;
        mul_cand_r   <= mul_cand_r << 1;
      end
    end
  end

  // Step the plane and row addresses
  pnp_csel_add #(
      .WIDTH(AXI_AW),
      .LOW_W(AXI_AW / 2)
  ) u_plane_add (
      .i_clk(i_clk),
      .i_a  (plane_base_r),
      .i_b  (AXI_AW'(walk_task_r.ext_plane_pitch)),
      .o_sum(plane_next)
  );

  pnp_csel_add #(
      .WIDTH(AXI_AW),
      .LOW_W(AXI_AW / 2)
  ) u_row_add (
      .i_clk(i_clk),
      .i_a  (row_base_r),
      .i_b  (AXI_AW'(walk_task_r.ext_row_pitch)),
      .o_sum(row_next)
  );

  // Walk rows, planes outermost
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_busy_r <= 1'b0;
    end else if (start_walk) begin
      walk_busy_r <= 1'b1;
    end else if (walk_done) begin
      walk_busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_walk) begin
      walk_task_r <= mul_task_r;
      walk_tag_r <= mul_tag_r;
      plane_base_r <= mul_acc_r;
      row_base_r <= mul_acc_r;
      sp_plane_r <= mul_task_r.sp.base;
      sp_row_r <= mul_task_r.sp.base;
      plane_r <= '0;
      row_r <= '0;
      y_r <= ((mul_task_r.kind == TASK_LOAD_WGT) || (mul_task_r.kind == TASK_LOAD_PAR)) ?
          '0 : (DIM_W + 2)'(mul_task_r.y0);
    end else if (walk_emit) begin
      if (walk_last_row) begin
        plane_r <= plane_r + 1'b1;
        row_r <= '0;
        y_r <= (DIM_W + 2)'(walk_task_r.y0);
        plane_base_r <= plane_next;
        row_base_r <= plane_next;
        sp_plane_r <= sp_plane_r + walk_task_r.sp.plane_pitch;
        sp_row_r <= sp_plane_r + walk_task_r.sp.plane_pitch;
      end else begin
        row_r <= row_r + 1'b1;
        y_r <= y_r + 1'b1;
        row_base_r <= row_next;
        sp_row_r <= sp_row_r + walk_task_r.sp.row_pitch;
      end
    end
  end

  // Row output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (out_free) begin
      out_valid_r <= walk_busy_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_emit) begin
      out_row_r.work <= walk_task_r;
      out_row_r.tag <= walk_tag_r;
      out_row_r.ext_row <= row_base_r;
      out_row_r.sp_row <= sp_row_r;
      out_row_r.in_image <= walk_linear ||
          (!y_r[DIM_W+1] && (y_r < (DIM_W + 2)'(walk_task_r.img_h)));
      out_row_r.plane_last <= walk_last_row;
      out_row_r.last <= walk_last_row && walk_last_plane;
    end
  end

  assign o_row_valid = out_valid_r;
  assign o_row = out_row_r;
  assign o_idle = (mul_state_r == MUL_IDLE) && !walk_busy_r && !out_valid_r;

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_row_valid && !i_row_ready |=>
                   o_row_valid && $stable(
      o_row
  ))
  else $error("pnp_dma_walk: row changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_task_valid && o_task_ready && !(i_task.kind inside {TASK_LOAD_WGT, TASK_LOAD_PAR})
                   |-> i_task.planes != '0 && i_task.rows != '0 && i_task.cols != '0)
  else $error("pnp_dma_walk: empty box");

`ifndef SYNTHESIS
  // Check the shared adder against each step's own sum
  function automatic addr_t mul_expected(input int unsigned step, input logic factor_bit,
                                         input logic negative, input addr_t acc, input addr_t cand,
                                         input addr_t base);
    if (step < MUL_STEPS) begin
      return factor_bit ? acc + cand : acc;
    end else if (step == MUL_STEPS) begin
      return negative ? ~acc + 1'b1 : acc;
    end
    return acc + base;
  endfunction

  a_mul_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mul_state_r == MUL_RUN |->
                   mul_sum == mul_expected(
      32'(mul_step_r), mul_factor_r[0], mul_negative_r, mul_acc_r, mul_cand_r, mul_task_r.ext_addr
  ))
  else $error("pnp_dma_walk: shared adder differs from the step sum");
`endif

endmodule
