// One-read one-write RAM wrapper

module pnp_ram_2p #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 128,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_re,
    input logic [AW-1:0] i_raddr,
    output logic [WIDTH-1:0] o_rdata,
    input logic i_we,
    input logic [AW-1:0] i_waddr,
    input logic [WIDTH-1:0] i_wdata
);

  // Behavioural model: a read of the address being written returns the old word
  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_we) begin
      mem_r[i_waddr] <= i_wdata;
    end
    if (i_re) begin
      o_rdata <= mem_r[i_raddr];
    end
  end

endmodule
