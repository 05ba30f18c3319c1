// ASAP7 fakeregfile_64x64 model

module fakeregfile_64x64 #(
    localparam int unsigned WORDS  = 64,
    localparam int unsigned BITS   = 64,
    localparam int unsigned ADDR_W = 6
) (
    input logic rclk,
    input logic wclk,
    output logic [BITS-1:0] rdata_out,
    input logic wen_in,
    input logic ren_in,
    input logic [ADDR_W-1:0] raddr_in,
    input logic [ADDR_W-1:0] waddr_in,
    input logic [BITS-1:0] wdata_in,
    input logic [BITS-1:0] wmask_in
);

  logic [BITS-1:0] mem_r[WORDS];

  // Write the bits under the mask
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_r[waddr_in] <= (mem_r[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read the old word on a collision and hold it until the next read
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_r[raddr_in];
    end
  end

  // Addresses known at every enabled edge
  assert property (@(posedge wclk) wen_in |-> !$isunknown(waddr_in))
  else $error("fakeregfile_64x64: unknown write address");
  assert property (@(posedge rclk) ren_in |-> !$isunknown(raddr_in))
  else $error("fakeregfile_64x64: unknown read address");

endmodule
