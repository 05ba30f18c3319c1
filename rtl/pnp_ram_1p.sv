// Single-port RAM wrapper

module pnp_ram_1p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 128,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_en,
    input logic i_we,
    input logic [AW-1:0] i_addr,
    input logic [WIDTH-1:0] i_wdata,
    output logic [WIDTH-1:0] o_rdata
);

  // Behavioural model: read data one cycle after the enable
  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        mem_r[i_addr] <= i_wdata;
      end else begin
        o_rdata <= mem_r[i_addr];
      end
    end
  end

endmodule
