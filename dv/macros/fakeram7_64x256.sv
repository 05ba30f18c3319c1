// ASAP7 fakeram7_64x256 model

module fakeram7_64x256 #(
    localparam int unsigned WORDS  = 64,
    localparam int unsigned BITS   = 256,
    localparam int unsigned ADDR_W = 6
) (
    input logic clk,
    output logic [BITS-1:0] rd_out,
    input logic we_in,
    input logic ce_in,
    input logic [ADDR_W-1:0] addr_in,
    input logic [BITS-1:0] wd_in
);

  logic [BITS-1:0] mem_r[WORDS];

  // Hold read data until the next read, because the wrapper's row select relies on it
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_r[addr_in] <= wd_in;
      end else begin
        rd_out <= mem_r[addr_in];
      end
    end
  end

  // Command known at every enabled edge
  assert property (@(posedge clk) ce_in |-> !$isunknown({we_in, addr_in}))
  else $error("fakeram7_64x256: unknown command");

endmodule
