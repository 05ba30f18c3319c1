// Carry-select adder

module pnp_csel_add #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned LOW_W = 16,
    // Register the low sum, its carry and both upper sums, and select after the
    // register, so that the sum is ready a cycle later
    parameter bit REGISTERED = 1'b0
) (
    // verilator lint_off UNUSEDSIGNAL
    // Only the registered form takes the clock
    input  logic             i_clk,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [WIDTH-1:0] i_a,
    input  logic [WIDTH-1:0] i_b,
    output logic [WIDTH-1:0] o_sum
);

  localparam int unsigned HIGH_W = WIDTH - LOW_W;

  logic [LOW_W:0] low;
  logic [LOW_W-1:0] low_sum;
  logic low_carry;

  // Hold both upper sums under keep. Without it synthesis merges them into one
  // adder behind the low carry and builds that as a ripple chain across the
  // whole width, which meets the unit's own timing but fails the whole design.
  (* keep = "true" *) logic [HIGH_W-1:0] high;
  (* keep = "true" *) logic [HIGH_W-1:0] high_inc;

  // Add the low part with its carry
  assign low = {1'b0, i_a[LOW_W-1:0]} + {1'b0, i_b[LOW_W-1:0]};

  // Add the upper parts for both carries
  if (REGISTERED) begin : g_registered
    always_ff @(posedge i_clk) begin
      low_sum <= low[LOW_W-1:0];
      low_carry <= low[LOW_W];
      high <= i_a[WIDTH-1:LOW_W] + i_b[WIDTH-1:LOW_W];
      high_inc <= i_a[WIDTH-1:LOW_W] + i_b[WIDTH-1:LOW_W] + HIGH_W'(1);
    end
  end else begin : g_direct
    assign low_sum = low[LOW_W-1:0];
    assign low_carry = low[LOW_W];
    assign high = i_a[WIDTH-1:LOW_W] + i_b[WIDTH-1:LOW_W];
    assign high_inc = i_a[WIDTH-1:LOW_W] + i_b[WIDTH-1:LOW_W] + HIGH_W'(1);
  end

  // Pick the upper sum by the low carry
  assign o_sum = {low_carry ? high_inc : high, low_sum};

  // Split strictly inside the width
  if (LOW_W == 0 || LOW_W >= WIDTH) begin : g_split_check
    $error("LOW_W must lie between 1 and WIDTH - 1");
  end

endmodule
