// MAC cell

module pnp_mac_cell
  import pnp_pkg::*;
(
    input logic i_clk,
    input logic i_en,
    input wreg_t i_weight,
    input elem_t i_data,
    output logic signed [ELEM_W+WREG_W-1:0] o_product
);

  // Register the product at the end of the first multiplier stage
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      o_product <= i_weight * i_data;
    end
  end

endmodule
