// Single-port wrapper checker

module pnp_ram_1p_check #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 128,
    parameter int unsigned LOW_WORDS = 8,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input  logic i_clk,
    input  logic i_run,
    output int   o_reads,
    output int   o_errors
);

  logic en;
  logic we;
  logic [AW-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  logic [WIDTH-1:0] model_mem[DEPTH];
  bit model_written[DEPTH];
  logic [WIDTH-1:0] model_rdata;
  bit model_known;

  pnp_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  `include "pnp_ram_check.svh"

  initial begin
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    o_reads = 0;
    o_errors = 0;
    model_known = 0;
  end

  // Update the reference model at the edge
  always @(posedge i_clk) begin
    if (en) begin
      if (we) begin
        model_mem[addr] = wdata;
        model_written[addr] = 1;
      end else begin
        model_rdata = model_mem[addr];
        model_known = model_written[addr];
      end
    end
  end

  // Check the held read data, then drive the next command
  always @(negedge i_clk) begin
    if (model_known) begin
      check_read("pnp_ram_1p");
      if (en && !we) begin
        o_reads++;
      end
    end
    en = i_run && ($urandom_range(99, 0) < 70);
    we = $urandom_range(1, 0) == 1;
    addr = random_addr();
    wdata = random_word();
  end

endmodule
