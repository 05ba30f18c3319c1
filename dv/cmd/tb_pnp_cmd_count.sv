// Command processor counter testbench

module tb_pnp_cmd_count;

  localparam int unsigned HALF_W = 4;
  localparam int unsigned CYCLES_DEFAULT = 20_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic inc = 1'b0;
  logic clear = 1'b0;
  logic capture = 1'b0;
  logic [HALF_W-1:0] lo;
  logic [HALF_W-1:0] hi;
  logic [HALF_W-1:0] sat;
  int cycles = CYCLES_DEFAULT;
  int failures = 0;
  int captures = 0;
  int wraps = 0;
  int saturated = 0;

  always #5 clk = ~clk;

  pnp_cmd_count64 #(
      .HALF_W(HALF_W)
  ) u_count (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_inc(inc),
      .i_clear(clear),
      .i_capture(capture),
      .o_lo(lo),
      .o_hi(hi)
  );

  pnp_cmd_satcount #(
      .WIDTH(HALF_W)
  ) u_sat (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_inc  (inc),
      .i_clear(clear),
      .o_count(sat)
  );

  // Reference counts
  longint count = 0;
  longint sat_count = 0;
  logic [HALF_W-1:0] hi_expected = '0;
  int hi_ready = 0;
  int since_capture = 2;

  task automatic fail(input string msg);
    failures++;
    $display("MISMATCH: %s", msg);
  endtask

  initial begin
    void'($value$plusargs("cycles=%d", cycles));
    $display("tb_pnp_cmd_count: %0d cycles, halves of %0d bits", cycles, HALF_W);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int c = 0; c < cycles; c++) begin
      // Check the values seen in the cycle that ends at this edge
      @(negedge clk);
      if (lo !== count[HALF_W-1:0]) fail($sformatf("LO %0d, expected %0d", lo, count % 16));
      if (sat !== sat_count[HALF_W-1:0])
        fail($sformatf("saturating %0d, expected %0d", sat, sat_count));
      if (hi_ready >= 2 && hi !== hi_expected) begin
        fail($sformatf("captured HI %0d, expected %0d", hi, hi_expected));
      end

      // Step the reference with the inputs of this cycle
      @(posedge clk);
      if (capture) begin
        hi_expected = count[2*HALF_W-1:HALF_W];
        hi_ready = 0;
        captures++;
      end
      if (clear) begin
        count = 0;
        sat_count = 0;
        hi_expected = '0;
        hi_ready = 2;
      end else if (inc) begin
        count = (count + 1) % (1 << (2 * HALF_W));
        if (count[HALF_W-1:0] == 0) wraps++;
        if (sat_count < (1 << HALF_W) - 1) sat_count++;
        else saturated++;
      end
      hi_ready++;

      // Drive the next cycle; a read of LO never follows another access phase directly
      inc   <= ($urandom_range(0, 99) < 80);
      clear <= ($urandom_range(0, 999) < 4);
      since_capture = capture ? 0 : since_capture + 1;
      capture <= (since_capture >= 1) && ($urandom_range(0, 99) < 30);
      if (clear) capture <= 1'b0;
      if (($urandom_range(0, 999) < 4)) begin
        clear   <= 1'b1;
        capture <= 1'b0;
      end
    end
    $display("tb_pnp_cmd_count: %0d captures, %0d wraps of LO, %0d cycles saturated", captures,
             wraps, saturated);
    if (captures < 100 || wraps < 10 || saturated < 10)
      fail("too few captures, wraps or saturations");
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", failures);
    $finish;
  end

endmodule
