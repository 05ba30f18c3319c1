// RAM wrapper testbench

module tb_pnp_ram_map;

  localparam int unsigned WATCHDOG_CYCLES = 1000000;
  localparam int unsigned ONE_PORT_SHAPES = 5;
  localparam int unsigned TWO_PORT_SHAPES = 4;
  localparam int unsigned MIN_READS = 100;

  logic clk;
  logic run;
  int cycles;
  int cycle;
  int failures;

  int reads_1p[ONE_PORT_SHAPES];
  int errors_1p[ONE_PORT_SHAPES];
  int reads_2p[TWO_PORT_SHAPES];
  int collisions_2p[TWO_PORT_SHAPES];
  int errors_2p[TWO_PORT_SHAPES];

  // Scratchpad bank, weight buffer half, one-macro and padded shapes, flop array
  pnp_ram_1p_check #(
      .DEPTH(4096),
      .WIDTH(128)
  ) u_1p_bank (
      .i_clk   (clk),
      .i_run   (run),
      .o_reads (reads_1p[0]),
      .o_errors(errors_1p[0])
  );

  pnp_ram_1p_check #(
      .DEPTH(2048),
      .WIDTH(256)
  ) u_1p_weights (
      .i_clk   (clk),
      .i_run   (run),
      .o_reads (reads_1p[1]),
      .o_errors(errors_1p[1])
  );

  pnp_ram_1p_check #(
      .DEPTH(64),
      .WIDTH(256)
  ) u_1p_single (
      .i_clk   (clk),
      .i_run   (run),
      .o_reads (reads_1p[2]),
      .o_errors(errors_1p[2])
  );

  pnp_ram_1p_check #(
      .DEPTH(256),
      .WIDTH(40)
  ) u_1p_padded (
      .i_clk   (clk),
      .i_run   (run),
      .o_reads (reads_1p[3]),
      .o_errors(errors_1p[3])
  );

  pnp_ram_1p_check #(
      .DEPTH(32),
      .WIDTH(64)
  ) u_1p_flops (
      .i_clk   (clk),
      .i_run   (run),
      .o_reads (reads_1p[4]),
      .o_errors(errors_1p[4])
  );

  // Read buffer, write buffer, accumulator row and flop array shapes
  pnp_ram_2p_check #(
      .DEPTH(256),
      .WIDTH(256)
  ) u_2p_read_buffer (
      .i_clk       (clk),
      .i_run       (run),
      .o_reads     (reads_2p[0]),
      .o_collisions(collisions_2p[0]),
      .o_errors    (errors_2p[0])
  );

  pnp_ram_2p_check #(
      .DEPTH(128),
      .WIDTH(288)
  ) u_2p_write_buffer (
      .i_clk       (clk),
      .i_run       (run),
      .o_reads     (reads_2p[1]),
      .o_collisions(collisions_2p[1]),
      .o_errors    (errors_2p[1])
  );

  pnp_ram_2p_check #(
      .DEPTH(64),
      .WIDTH(288)
  ) u_2p_accumulator (
      .i_clk       (clk),
      .i_run       (run),
      .o_reads     (reads_2p[2]),
      .o_collisions(collisions_2p[2]),
      .o_errors    (errors_2p[2])
  );

  pnp_ram_2p_check #(
      .DEPTH(16),
      .WIDTH(64)
  ) u_2p_flops (
      .i_clk       (clk),
      .i_run       (run),
      .o_reads     (reads_2p[3]),
      .o_collisions(collisions_2p[3]),
      .o_errors    (errors_2p[3])
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Watchdog
  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        $display("TEST FAILED: watchdog after %0d cycles", cycle);
        $finish;
      end
    end
  end

  // Run the traffic, then tally every checker
  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 20000;
    end
`ifdef PNP_ASAP7_MACROS
    $display("tb_pnp_ram_map: macro-mapped wrappers, %0d cycles", cycles);
`else
    $display("tb_pnp_ram_map: behavioural wrappers, %0d cycles", cycles);
`endif
    run = 1'b0;
    repeat (2) @(posedge clk);
    run = 1'b1;
    for (int block = 0; block < 10; block++) begin
      repeat (cycles / 10) @(posedge clk);
      $display("tb_pnp_ram_map: %0d of %0d cycles", (block + 1) * (cycles / 10), cycles);
    end
    run = 1'b0;
    repeat (4) @(posedge clk);

    failures = 0;
    for (int shape = 0; shape < ONE_PORT_SHAPES; shape++) begin
      $display("one-port shape %0d: %0d reads checked, %0d errors", shape, reads_1p[shape],
               errors_1p[shape]);
      if (errors_1p[shape] != 0 || reads_1p[shape] < MIN_READS) begin
        failures++;
      end
    end
    for (int shape = 0; shape < TWO_PORT_SHAPES; shape++) begin
      $display("two-port shape %0d: %0d reads checked, %0d on the written word, %0d errors", shape,
               reads_2p[shape], collisions_2p[shape], errors_2p[shape]);
      if (errors_2p[shape] != 0 || reads_2p[shape] < MIN_READS || collisions_2p[shape] == 0) begin
        failures++;
      end
    end
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d shapes with errors or too few checked reads", failures);
    end
    $finish;
  end

endmodule
