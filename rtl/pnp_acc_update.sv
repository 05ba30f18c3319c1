// Accumulator update pipeline

module pnp_acc_update
  import pnp_pkg::*;
  import pnp_fp_pkg::*;
  import pnp_acc_pkg::*;
#(
    parameter int unsigned BUFFERS = 2
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_clear,
    input  logic                               i_p_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The step also carries the window fields of the input transform
    input  step_t                              i_p_step,
    // verilator lint_on UNUSEDSIGNAL
    input  psums_t                             i_p_data,
    output logic     [BUFFERS-1:0]             o_read,
    output logic     [ ROW_AW-1:0]             o_read_row,
    output logic                               o_read_add,
    input  acc_row_t [BUFFERS-1:0]             i_rdata,
    output logic     [BUFFERS-1:0]             o_hold,
    output logic     [BUFFERS-1:0][GROUPS-1:0] o_we,
    output logic     [BUFFERS-1:0]             o_meta_we,
    output logic     [ ROW_AW-1:0]             o_write_row,
    output acc_row_t                           o_write_data,
    output logic     [ META_W-1:0]             o_write_meta,
    output logic     [BUFFERS-1:0]             o_done,
    output logic                               o_busy
);

  // Step fields kept
  typedef struct packed {
    logic fp16;
    logic buffer;
    logic [ROW_AW-1:0] row;
    logic acc_last;
    logic [OX_W-1:0] ox;
    logic [OY_W-1:0] oy;
  } upd_t;

  // Quarter rows of FP32 updates
  localparam int unsigned QUARTERS = FP_STEP_CYCLES;
  localparam int unsigned QUARTER_GROUPS = GROUPS / QUARTERS;
  typedef logic [QUARTER_GROUPS-1:0][LANES-1:0][31:0] fp_quarter_t;

  // Input registers
  logic in_valid_r;
  upd_t in_step_r;
  logic in_add_r;
  logic in_idle_r;
  psums_t in_data_r;

  // Step pipeline
  // INT8 rows are written in t3. FP32 quarter q enters the adders in t1 + q and is
  // written in t4 + q.
  logic step_work;
  logic t1_valid_r;
  logic t1_work_r;
  upd_t t1_step_r;
  psums_t t1_psum_r;
  logic [BUFFERS-1:0] t1_take_r;
  logic t2_valid_r;
  logic t2_work_r;
  upd_t t2_step_r;
  psums_t t2_psum_r;
  acc_row_t t2_old_r;
  logic t3_valid_r;
  logic t3_work_r;
  upd_t t3_step_r;
  acc_row_t t3_sum_r;
  // verilator lint_off UNUSEDSIGNAL
  // Only FP16 steps reach t4
  upd_t t4_step_r;
  // verilator lint_on UNUSEDSIGNAL
  acc_row_t t2_sum;
  acc_row_t t1_old;
  logic [QUARTERS-1:0] add_work_r;
  logic [QUARTERS-1:0][BUFFERS-1:0] add_take_r;
  logic [QUARTERS-1:0] add_fresh_r;
  logic [QUARTERS-1:0] write_valid_r;
  logic [QUARTERS-1:0] write_work_r;
  fp_quarter_t add_old;
  fp_quarter_t add_psum;
  fp_quarter_t fp_sum;
  logic int_write;
  logic fp_write;
  logic write_buffer;

  // Register the array outputs
  // Keep nothing else behind the ports, because the array's outputs arrive late in the cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else if (i_clear) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_p_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    in_step_r.fp16 <= i_p_step.fp16;
    in_step_r.buffer <= i_p_step.buffer;
    in_step_r.row <= i_p_step.row;
    in_step_r.acc_last <= i_p_step.acc_last;
    in_step_r.ox <= i_p_step.ox;
    in_step_r.oy <= i_p_step.oy;
    in_add_r <= i_p_step.add;
    in_idle_r <= i_p_step.idle;
    in_data_r <= i_p_data;
  end

  // Flag steps that update rows
  assign step_work = in_valid_r & ~in_idle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t1_valid_r <= 1'b0;
      t1_work_r  <= 1'b0;
      t2_valid_r <= 1'b0;
      t2_work_r  <= 1'b0;
      t3_valid_r <= 1'b0;
      t3_work_r  <= 1'b0;
    end else if (i_clear) begin
      t1_valid_r <= 1'b0;
      t1_work_r  <= 1'b0;
      t2_valid_r <= 1'b0;
      t2_work_r  <= 1'b0;
      t3_valid_r <= 1'b0;
      t3_work_r  <= 1'b0;
    end else begin
      t1_valid_r <= in_valid_r;
      t1_work_r  <= step_work;
      t2_valid_r <= t1_valid_r;
      t2_work_r  <= t1_work_r;
      t3_valid_r <= t2_valid_r;
      t3_work_r  <= t2_work_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid_r) begin
      t1_step_r <= in_step_r;
    end
    if (step_work) begin
      for (int b = 0; b < BUFFERS; b++) begin
        t1_take_r[b] <= in_add_r & (in_step_r.buffer == 1'(b));
      end
      t1_psum_r <= in_data_r;
    end
    if (t1_valid_r) begin
      t2_step_r <= t1_step_r;
    end
    if (t1_work_r && !t1_step_r.fp16) begin
      t2_psum_r <= t1_psum_r;
      t2_old_r  <= t1_old;
    end
    if (t2_valid_r) begin
      t3_step_r <= t2_step_r;
    end
    if (t2_work_r && !t2_step_r.fp16) begin
      t3_sum_r <= t2_sum;
    end
    if (t3_valid_r && t3_step_r.fp16) begin
      t4_step_r <= t3_step_r;
    end
  end

  // Zero old rows of writes
  always_comb begin
    t1_old = '0;
    for (int b = 0; b < BUFFERS; b++) begin
      if (t1_take_r[b]) begin
        t1_old = i_rdata[b];
      end
    end
  end

  // Add the sign-extended sums
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int l = 0; l < LANES; l++) begin
        t2_sum[g][l] = t2_old_r[g][l] + ACC_W'(t2_psum_r[g][l]);
      end
    end
  end

  // Decode one-hot quarter selects
  // Registered selects make each adder input a plain AND-OR of the read data. The read
  // data holds from t1 to t4, because no other read reaches the buffer while it takes
  // steps and the next FP16 step reads no earlier than t4.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      add_work_r <= '0;
      add_take_r <= '0;
      add_fresh_r <= '0;
      write_valid_r <= '0;
      write_work_r <= '0;
    end else if (i_clear) begin
      add_work_r <= '0;
      add_take_r <= '0;
      add_fresh_r <= '0;
      write_valid_r <= '0;
      write_work_r <= '0;
    end else begin
      add_work_r <= {add_work_r[QUARTERS-2:0], step_work & in_step_r.fp16};
      write_valid_r <= {write_valid_r[QUARTERS-2:0], t3_valid_r & t3_step_r.fp16};
      write_work_r <= {write_work_r[QUARTERS-2:0], t3_work_r & t3_step_r.fp16};
      for (int b = 0; b < BUFFERS; b++) begin
        add_take_r[0][b] <= step_work & in_step_r.fp16 & in_add_r & (in_step_r.buffer == 1'(b));
      end
      add_fresh_r[0] <= step_work & in_step_r.fp16 & ~in_add_r;
      for (int q = 1; q < QUARTERS; q++) begin
        add_take_r[q]  <= add_take_r[q-1];
        add_fresh_r[q] <= add_fresh_r[q-1];
      end
    end
  end

  // Select the quarter to add
  // A writing step adds its sums to -0, the IEEE additive identity, so a -0 sum is kept
  // and every update is rounded once.
  always_comb begin
    for (int k = 0; k < QUARTER_GROUPS; k++) begin
      for (int l = 0; l < LANES; l++) begin
        add_old[k][l]  = '0;
        add_psum[k][l] = '0;
        for (int q = 0; q < QUARTERS; q++) begin
          add_old[k][l][31] = add_old[k][l][31] | add_fresh_r[q];
          for (int b = 0; b < BUFFERS; b++) begin
            add_old[k][l] = add_old[k][l] |
                ({32{add_take_r[q][b]}} & i_rdata[b][QUARTER_GROUPS*q+k][l][31:0]);
          end
          add_psum[k][l] = add_psum[k][l] |
              ({32{add_work_r[q]}} & t1_psum_r[QUARTER_GROUPS*q+k][l]);
        end
      end
    end
  end

  // Add in FP32
  for (genvar k = 0; k < QUARTER_GROUPS; k++) begin : g_fp_group
    for (genvar l = 0; l < LANES; l++) begin : g_fp_lane
      pnp_fp_add u_add (
          .i_clk(i_clk),
          .i_en (1'b1),
          .i_a  (add_old[k][l]),
          .i_b  (add_psum[k][l]),
          .o_sum(fp_sum[k][l])
      );
    end
  end

  // Write the updated rows
  // The t4 register holds an FP16 step through its four writes, because the next FP16
  // step reaches t3 no earlier than the last of them.
  assign int_write = t3_work_r & ~t3_step_r.fp16;
  assign fp_write  = write_work_r != '0;

  always_comb begin
    write_buffer = t3_step_r.buffer;
    o_write_row  = t3_step_r.row;
    o_write_meta = {t3_step_r.ox, t3_step_r.oy};
    o_write_data = t3_sum_r;
    if (fp_write) begin
      write_buffer = t4_step_r.buffer;
      o_write_row  = t4_step_r.row;
      o_write_meta = {t4_step_r.ox, t4_step_r.oy};
      for (int g = 0; g < GROUPS; g++) begin
        for (int l = 0; l < LANES; l++) begin
          o_write_data[g][l] = ACC_W'(fp_sum[g%QUARTER_GROUPS][l]);
        end
      end
    end
  end

  // Write enables
  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      o_meta_we[b] = (int_write | write_work_r[0]) & (write_buffer == 1'(b));
      for (int g = 0; g < GROUPS; g++) begin
        o_we[b][g] = (int_write | write_work_r[g/QUARTER_GROUPS]) & (write_buffer == 1'(b));
      end
    end
  end

  // Read the old row
  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      o_read[b] = step_work & (in_step_r.buffer == 1'(b));
    end
  end

  assign o_read_row = in_step_r.row;
  assign o_read_add = in_add_r;

  // Hold rows for FP32 quarters
  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      o_hold[b] = add_work_r[0] && t1_step_r.buffer == 1'(b) ||
          add_work_r[1] && t2_step_r.buffer == 1'(b) ||
          add_work_r[2] && t3_step_r.buffer == 1'(b);
    end
  end

  // Mark buffers complete
  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      o_done[b] = t3_valid_r && t3_step_r.acc_last && !t3_step_r.fp16 &&
          t3_step_r.buffer == 1'(b) ||
          write_valid_r[QUARTERS-1] && t4_step_r.acc_last && t4_step_r.buffer == 1'(b);
    end
  end

  assign o_busy = in_valid_r | t1_valid_r | t2_valid_r | t3_valid_r | (write_valid_r != '0);

`ifndef SYNTHESIS
  logic last_acc_known_r;
  logic last_acc_buf_r;
  logic pipe_int;
  logic pipe_fp;

  // Track the last accumulation
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      last_acc_known_r <= 1'b0;
      last_acc_buf_r   <= 1'b0;
    end else if (i_p_valid && i_p_step.acc_last) begin
      last_acc_known_r <= 1'b1;
      last_acc_buf_r   <= i_p_step.buffer;
    end
  end

  // Check row hazards
  property p_row_hazard;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    step_work |->
      !(t1_work_r && t1_step_r.buffer == in_step_r.buffer && t1_step_r.row == in_step_r.row) &&
      !(t2_work_r && t2_step_r.buffer == in_step_r.buffer && t2_step_r.row == in_step_r.row) &&
      !(t3_work_r && t3_step_r.buffer == in_step_r.buffer && t3_step_r.row == in_step_r.row) &&
      !(write_work_r != '0 && t4_step_r.buffer == in_step_r.buffer &&
        t4_step_r.row == in_step_r.row);
  endproperty
  a_row_hazard :
  assert property (p_row_hazard);

  // Check formats never mix
  assign pipe_int = (t1_valid_r & ~t1_step_r.fp16) | (t2_valid_r & ~t2_step_r.fp16) |
      (t3_valid_r & ~t3_step_r.fp16);
  assign pipe_fp = (t1_valid_r & t1_step_r.fp16) | (t2_valid_r & t2_step_r.fp16) |
      (t3_valid_r & t3_step_r.fp16) | (write_valid_r != '0);

  property p_one_format;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) !(pipe_int && pipe_fp);
  endproperty
  a_one_format :
  assert property (p_one_format);

  // Check one quarter a cycle
  property p_one_quarter;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) $onehot0(
        add_work_r
    ) && $onehot0(
        write_work_r
    ) && !(int_write && fp_write);
  endproperty
  a_one_quarter :
  assert property (p_one_quarter);

  // Check the adder latency
  initial begin
    assert (FP_ADD_LAT == 3 && GROUPS % QUARTERS == 0)
    else $error("pnp_acc_update: the FP32 update expects a three-cycle adder and whole quarters");
  end

  // Check the FP16 step rate
  property p_fp_step_rate;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_p_valid && i_p_step.fp16 |=> !i_p_valid [* FP_STEP_CYCLES - 1];
  endproperty
  a_fp_step_rate :
  assert property (p_fp_step_rate);

  // Check buffers alternate
  property p_acc_order;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_p_valid && i_p_step.acc_last && last_acc_known_r |-> i_p_step.buffer != last_acc_buf_r;
  endproperty
  a_acc_order :
  assert property (p_acc_order);
`endif

endmodule
