// Command processor 64-bit event counter

module pnp_cmd_count64 #(
    parameter int unsigned HALF_W = 32
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_inc,
    input logic i_clear,
    input logic i_capture,
    output logic [HALF_W-1:0] o_lo,
    output logic [HALF_W-1:0] o_hi
);

  logic [HALF_W-1:0] lo_r;
  logic [HALF_W-1:0] hi_r;
  logic carry_r;
  logic [HALF_W-1:0] capture_r;
  logic capture_fix_r;

  // Count with a registered carry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lo_r <= '0;
      hi_r <= '0;
      carry_r <= 1'b0;
    end else if (i_clear) begin
      lo_r <= '0;
      hi_r <= '0;
      carry_r <= 1'b0;
    end else begin
      if (i_inc) begin
        lo_r <= lo_r + 1'b1;
      end
      carry_r <= i_inc && (lo_r == '1);
      if (carry_r) begin
        hi_r <= hi_r + 1'b1;
      end
    end
  end

  // Capture the upper half on a read of the lower half
  // A carry in flight is added a cycle later, which is before the next APB access phase.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_r <= '0;
      capture_fix_r <= 1'b0;
    end else if (i_clear) begin
      capture_r <= '0;
      capture_fix_r <= 1'b0;
    end else if (i_capture) begin
      capture_r <= hi_r;
      capture_fix_r <= carry_r;
    end else begin
      if (capture_fix_r) begin
        capture_r <= capture_r + 1'b1;
      end
      capture_fix_r <= 1'b0;
    end
  end

  assign o_lo = lo_r;
  assign o_hi = capture_r;

  assert property (@(posedge i_clk) disable iff (!i_rst_n) carry_r |-> lo_r == '0)
  else $error("pnp_cmd_count64: carry without a wrap of the lower half");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_capture |=> !i_capture)
  else $error("pnp_cmd_count64: captures in consecutive cycles");

endmodule
