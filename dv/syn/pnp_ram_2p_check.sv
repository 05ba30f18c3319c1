// One-read one-write wrapper checker

module pnp_ram_2p_check #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 128,
    parameter int unsigned LOW_WORDS = 4,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input  logic i_clk,
    input  logic i_run,
    output int   o_reads,
    output int   o_collisions,
    output int   o_errors
);

  logic re;
  logic [AW-1:0] raddr;
  logic we;
  logic [AW-1:0] waddr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  logic [WIDTH-1:0] model_mem[DEPTH];
  bit model_written[DEPTH];
  logic [WIDTH-1:0] model_rdata;
  bit model_known;

  pnp_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (re),
      .i_raddr(raddr),
      .o_rdata(rdata),
      .i_we   (we),
      .i_waddr(waddr),
      .i_wdata(wdata)
  );

  `include "pnp_ram_check.svh"

  initial begin
    re = 1'b0;
    we = 1'b0;
    raddr = '0;
    waddr = '0;
    wdata = '0;
    o_reads = 0;
    o_collisions = 0;
    o_errors = 0;
    model_known = 0;
  end

  // Read the old word, then write, at the edge
  always @(posedge i_clk) begin
    if (re) begin
      model_rdata = model_mem[raddr];
      model_known = model_written[raddr];
    end
    if (we) begin
      model_mem[waddr] = wdata;
      model_written[waddr] = 1;
    end
  end

  // Check the held read data, then drive the next commands
  always @(negedge i_clk) begin
    if (model_known) begin
      check_read("pnp_ram_2p");
      if (re) begin
        o_reads++;
        if (we && raddr == waddr) begin
          o_collisions++;
        end
      end
    end
    re = i_run && ($urandom_range(99, 0) < 60);
    we = i_run && ($urandom_range(99, 0) < 60);
    raddr = random_addr();
    waddr = ($urandom_range(3, 0) == 0) ? raddr : random_addr();
    wdata = random_word();
  end

endmodule
