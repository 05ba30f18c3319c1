// APB4 master

module pnp_apb_bfm #(
    parameter int unsigned AW          = 12,
    parameter int unsigned DW          = 32,
    parameter int unsigned TIMEOUT     = 64,
    parameter int unsigned DRIVE_DELAY = 1
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    output logic            o_psel,
    output logic            o_penable,
    output logic            o_pwrite,
    output logic [  AW-1:0] o_paddr,
    output logic [  DW-1:0] o_pwdata,
    output logic [DW/8-1:0] o_pstrb,
    output logic [     2:0] o_pprot,
    input  logic [  DW-1:0] i_prdata,
    input  logic            i_pready,
    input  logic            i_pslverr
);

  int unsigned failures = 0;
  int unsigned last_wait;
  logic last_slverr;

  // Drive an idle bus until the first access
  initial begin
    o_psel = 1'b0;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    o_paddr = '0;
    o_pwdata = '0;
    o_pstrb = '0;
    o_pprot = '0;
  end

  // Move to the drive point just after a clock edge
  task automatic sync();
    @(posedge i_clk);
    #(DRIVE_DELAY);
  endtask

  // Setup and access phases; returns at the drive point after the handshake edge
  task automatic transfer(bit is_write, logic [AW-1:0] addr, logic [DW-1:0] wdata,
                          logic [DW/8-1:0] strb, output logic [DW-1:0] rdata, output logic slverr);
    int unsigned waited;
    o_psel = 1'b1;
    o_penable = 1'b0;
    o_pwrite = is_write;
    o_paddr = addr;
    o_pwdata = is_write ? wdata : '0;
    o_pstrb = is_write ? strb : '0;
    o_pprot = 3'b000;
    sync();
    o_penable = 1'b1;
    waited = 0;
    forever begin
      @(posedge i_clk);
      if (i_pready) break;
      waited++;
      if (waited >= TIMEOUT) begin
        failures++;
        $display("APB FAIL: no PREADY within %0d cycles at address %h", TIMEOUT, addr);
        break;
      end
    end
    last_wait = waited;
    rdata = i_prdata;
    slverr = i_pslverr;
    #(DRIVE_DELAY);
    o_psel = 1'b0;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    o_pstrb = '0;
  endtask

  // Write; its PSLVERR is left in last_slverr
  task automatic write(logic [AW-1:0] addr, logic [DW-1:0] data, logic [DW/8-1:0] strb = '1);
    logic [DW-1:0] unused;
    transfer(1'b1, addr, data, strb, unused, last_slverr);
  endtask

  task automatic read(logic [AW-1:0] addr, output logic [DW-1:0] data, output logic slverr);
    transfer(1'b0, addr, '0, '0, data, slverr);
    last_slverr = slverr;
  endtask

  // Hold a read in its access phase through reset; PREADY must stay low
  task automatic probe_reset(int unsigned cycles);
    o_psel = 1'b1;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    o_paddr = '0;
    repeat (cycles) begin
      @(posedge i_clk);
      #(DRIVE_DELAY);
      o_penable = 1'b1;
    end
    o_psel = 1'b0;
    o_penable = 1'b0;
  endtask

  // Ready in reset
  a_pready_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !i_pready)
  else begin
    failures++;
    $error("pnp_apb_bfm: PREADY high while the block is in reset");
  end

endmodule
