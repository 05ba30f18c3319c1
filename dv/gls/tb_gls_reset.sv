// Reset from unknown state

module tb_gls_reset;
  import pnp_pkg::*;

  // Hold reset for one cycle unless told otherwise. The specification sets no
  // minimum length, so the shortest synchronous reset must already do.
  localparam int unsigned RESET_CYCLES_DEFAULT = 1;
  localparam int unsigned WATCH_CYCLES_DEFAULT = 1000;
  localparam int unsigned REPORT_LIMIT = 20;

  // Clock and reset
  logic clk;
  logic rst_n;
  int unsigned reset_cycles;
  int unsigned watch_cycles;
  bit trace;

  // APB
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [APB_AW-1:0] apb_paddr;
  logic [APB_DW-1:0] apb_pwdata;
  logic [APB_DW/8-1:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic [APB_DW-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;

  // AXI
  logic [AXI_IDW-1:0] axi_awid;
  addr_t axi_awaddr;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic axi_awlock;
  logic [3:0] axi_awcache;
  logic [2:0] axi_awprot;
  logic axi_awvalid;
  logic axi_awready;
  logic [AXI_DW-1:0] axi_wdata;
  logic [AXI_SW-1:0] axi_wstrb;
  logic axi_wlast;
  logic axi_wvalid;
  logic axi_wready;
  logic [AXI_IDW-1:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_bvalid;
  logic axi_bready;
  logic [AXI_IDW-1:0] axi_arid;
  addr_t axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic axi_arlock;
  logic [3:0] axi_arcache;
  logic [2:0] axi_arprot;
  logic axi_arvalid;
  logic axi_arready;
  logic [AXI_IDW-1:0] axi_rid;
  logic [AXI_DW-1:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic axi_rvalid;
  logic axi_rready;

  // Interrupts
  logic irq_done;
  logic irq_error;

  // Results
  int unsigned errors;
  int unsigned reported;

  pnp_top u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_apb_psel   (apb_psel),
      .i_apb_penable(apb_penable),
      .i_apb_pwrite (apb_pwrite),
      .i_apb_paddr  (apb_paddr),
      .i_apb_pwdata (apb_pwdata),
      .i_apb_pstrb  (apb_pstrb),
      .i_apb_pprot  (apb_pprot),
      .o_apb_prdata (apb_prdata),
      .o_apb_pready (apb_pready),
      .o_apb_pslverr(apb_pslverr),
      .o_axi_awid   (axi_awid),
      .o_axi_awaddr (axi_awaddr),
      .o_axi_awlen  (axi_awlen),
      .o_axi_awsize (axi_awsize),
      .o_axi_awburst(axi_awburst),
      .o_axi_awlock (axi_awlock),
      .o_axi_awcache(axi_awcache),
      .o_axi_awprot (axi_awprot),
      .o_axi_awvalid(axi_awvalid),
      .i_axi_awready(axi_awready),
      .o_axi_wdata  (axi_wdata),
      .o_axi_wstrb  (axi_wstrb),
      .o_axi_wlast  (axi_wlast),
      .o_axi_wvalid (axi_wvalid),
      .i_axi_wready (axi_wready),
      .i_axi_bid    (axi_bid),
      .i_axi_bresp  (axi_bresp),
      .i_axi_bvalid (axi_bvalid),
      .o_axi_bready (axi_bready),
      .o_axi_arid   (axi_arid),
      .o_axi_araddr (axi_araddr),
      .o_axi_arlen  (axi_arlen),
      .o_axi_arsize (axi_arsize),
      .o_axi_arburst(axi_arburst),
      .o_axi_arlock (axi_arlock),
      .o_axi_arcache(axi_arcache),
      .o_axi_arprot (axi_arprot),
      .o_axi_arvalid(axi_arvalid),
      .i_axi_arready(axi_arready),
      .i_axi_rid    (axi_rid),
      .i_axi_rdata  (axi_rdata),
      .i_axi_rresp  (axi_rresp),
      .i_axi_rlast  (axi_rlast),
      .i_axi_rvalid (axi_rvalid),
      .o_axi_rready (axi_rready),
      .o_irq_done   (irq_done),
      .o_irq_error  (irq_error)
  );

  // Control outputs by name, in the order of the report
  localparam int unsigned CONTROL_COUNT = 9;
  localparam string CONTROL_NAMES[CONTROL_COUNT] = '{
      "o_apb_pready",
      "o_apb_pslverr",
      "o_axi_awvalid",
      "o_axi_wvalid",
      "o_axi_bready",
      "o_axi_arvalid",
      "o_axi_rready",
      "o_irq_done",
      "o_irq_error"
  };
  logic [CONTROL_COUNT-1:0] control;
  assign control = {
    irq_error,
    irq_done,
    axi_rready,
    axi_arvalid,
    axi_bready,
    axi_wvalid,
    axi_awvalid,
    apb_pslverr,
    apb_pready
  };

  // Request fields behind each valid: ID, address, length, size, burst, lock, cache, protection
  localparam int unsigned REQUEST_BITS = AXI_IDW + AXI_AW + 8 + 3 + 2 + 1 + 4 + 3;
  logic [REQUEST_BITS-1:0] aw_fields;
  logic [REQUEST_BITS-1:0] ar_fields;
  logic [ AXI_DW+AXI_SW:0] w_fields;
  assign aw_fields = {
    axi_awid, axi_awaddr, axi_awlen, axi_awsize, axi_awburst, axi_awlock, axi_awcache, axi_awprot
  };
  assign ar_fields = {
    axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst, axi_arlock, axi_arcache, axi_arprot
  };
  assign w_fields = {axi_wdata, axi_wstrb, axi_wlast};

  // Outputs that must be low while reset is asserted
  logic [CONTROL_COUNT-1:0] low_in_reset;
  assign low_in_reset = 9'b001111101;

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Report one failed check
  function automatic void fail(string what);
    errors++;
    if (reported < REPORT_LIMIT) $display("CHECK FAILED: %s", what);
    reported++;
  endfunction

  // Check every control output in one cycle
  function automatic void check_known(int unsigned cycle_no, bit in_reset);
    if (trace) begin
      $display("reset: cycle %0d %s reset, control outputs %b (o_irq_error down to o_apb_pready)",
               cycle_no, in_reset ? "of" : "after", control);
    end
    for (int i = 0; i < CONTROL_COUNT; i++) begin
      if ($isunknown(control[i])) begin
        fail($sformatf(
             "%s is %b in cycle %0d %s reset",
             CONTROL_NAMES[i],
             control[i],
             cycle_no,
             in_reset ? "of" : "after"
             ));
      end else if (in_reset && low_in_reset[i] && control[i] !== 1'b0) begin
        fail($sformatf("%s is high in cycle %0d of reset", CONTROL_NAMES[i], cycle_no));
      end
    end
  endfunction

  // Check that a request's fields are known while its valid is high
  function automatic void check_payload(int unsigned cycle_no);
    if (axi_awvalid === 1'b1 && $isunknown(aw_fields)) begin
      fail($sformatf("AW fields unknown with o_axi_awvalid high in cycle %0d", cycle_no));
    end
    if (axi_arvalid === 1'b1 && $isunknown(ar_fields)) begin
      fail($sformatf("AR fields unknown with o_axi_arvalid high in cycle %0d", cycle_no));
    end
    if (axi_wvalid === 1'b1 && $isunknown({axi_wstrb, axi_wlast})) begin
      fail($sformatf("W strobes or last unknown with o_axi_wvalid high in cycle %0d", cycle_no));
    end
  endfunction

  // Count unknown bits of each data output
  function automatic void report_data();
    $display("reset: unknown data bits at the end: prdata %0d, AW %0d, W %0d, AR %0d",
             $countbits(apb_prdata, 1'bx, 1'bz), $countbits(aw_fields, 1'bx, 1'bz),
             $countbits(w_fields, 1'bx, 1'bz), $countbits(ar_fields, 1'bx, 1'bz));
  endfunction

  // Main sequence
  initial begin
    int unsigned unknown_at_start;
    errors = 0;
    reported = 0;
    reset_cycles = RESET_CYCLES_DEFAULT;
    watch_cycles = WATCH_CYCLES_DEFAULT;
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    void'($value$plusargs("watch_cycles=%d", watch_cycles));
    trace = $test$plusargs("trace");

    // Hold every input idle, with the slave readies high
    rst_n = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    axi_awready = 1'b1;
    axi_wready = 1'b1;
    axi_bid = '0;
    axi_bresp = '0;
    axi_bvalid = 1'b0;
    axi_arready = 1'b1;
    axi_rid = '0;
    axi_rdata = '0;
    axi_rresp = '0;
    axi_rlast = 1'b0;
    axi_rvalid = 1'b0;

    // Count unknown outputs before the first edge
    #1;
    unknown_at_start = 0;
    for (int i = 0; i < CONTROL_COUNT; i++) begin
      if ($isunknown(control[i])) begin
        unknown_at_start++;
        $display("reset: %s is %b before the first clock edge", CONTROL_NAMES[i], control[i]);
      end
    end
    $display("reset: %0d of %0d control outputs unknown before the first clock edge",
             unknown_at_start, CONTROL_COUNT);

    // A start with every output known means registers were given values
    if (unknown_at_start == 0) begin
      fail("no control output is unknown before the first clock edge");
    end

    // Hold reset, checking each cycle after the first edge
    $display("reset: i_rst_n low for %0d cycles", reset_cycles);
    for (int unsigned c = 0; c < reset_cycles; c++) begin
      @(posedge clk);
      @(negedge clk);
      check_known(c, 1'b1);
    end

    // Release reset at the falling edge and watch the idle block
    rst_n = 1'b1;
    $display("reset: i_rst_n high, watching %0d cycles", watch_cycles);
    for (int unsigned c = 0; c < watch_cycles; c++) begin
      @(posedge clk);
      @(negedge clk);
      check_known(c, 1'b0);
      check_payload(c);
    end

    // Report the data outputs that stay unknown behind a low valid
    report_data();

    if (reported > REPORT_LIMIT) $display("%0d more failures not listed", reported - REPORT_LIMIT);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d checks failed", errors);
    $finish;
  end

endmodule
