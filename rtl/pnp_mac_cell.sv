// MAC cell

module pnp_mac_cell
  import pnp_pkg::*;
(
    input logic i_clk,
    input logic i_en,
    input logic i_unsigned,
    input logic [WREG_W-1:0] i_weight,
    input logic [ELEM_W-1:0] i_data,
    output logic [ELEM_W+WREG_W-1:0] o_product
);

  logic signed [WREG_W:0] weight;
  logic signed [ELEM_W:0] data;
  logic signed [ELEM_W+WREG_W-1:0] product;

  // Extend the operands
  assign weight = {~i_unsigned & i_weight[WREG_W-1], i_weight};
  assign data = {~i_unsigned & i_data[ELEM_W-1], i_data};
  assign product = (ELEM_W + WREG_W)'(weight * data);

  // Register the first stage
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      o_product <= product;
    end
  end

endmodule
