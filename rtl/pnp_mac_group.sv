// MAC position group

module pnp_mac_group
  import pnp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_load,
    input logic i_swap,
    input elem_t [LANES-1:0] i_data,
    input logic i_wset_write,
    input wset_t i_wset_data,
    input logic i_mul_en,
    input logic i_sum_en,
    output psum_t [LANES-1:0] o_psum
);

  localparam int unsigned PROD_W = ELEM_W + WREG_W;
  localparam int unsigned TREE_W = PROD_W + $clog2(LANES);

  wset_t shadow_r;
  wset_t active_r;
  elem_t [LANES-1:0] data_r;
  logic signed [PROD_W-1:0] product[LANES][LANES];
  logic signed [TREE_W-1:0] tree_sum[LANES];

  // Fill the shadow set
  always_ff @(posedge i_clk) begin
    if (i_wset_write) begin
      shadow_r <= i_wset_data;
    end
  end

  // Activate the shadow set with the step that carries the swap
  always_ff @(posedge i_clk) begin
    if (i_swap) begin
      active_r <= shadow_r;
    end
  end

  // Capture the transformed inputs
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      data_r <= i_data;
    end
  end

  // Multiply every weight of the active set by its input lane
  for (genvar o = 0; o < LANES; o++) begin : g_out
    for (genvar i = 0; i < LANES; i++) begin : g_in
      pnp_mac_cell u_cell (
          .i_clk(i_clk),
          .i_en(i_mul_en),
          .i_weight(active_r[o][i]),
          .i_data(data_r[i]),
          .o_product(product[o][i])
      );
    end
  end

  // Sum the eight products of each output lane
  always_comb begin
    for (int o = 0; o < LANES; o++) begin
      tree_sum[o] = '0;
      for (int i = 0; i < LANES; i++) begin
        tree_sum[o] = tree_sum[o] + TREE_W'(product[o][i]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sum_en) begin
      for (int o = 0; o < LANES; o++) begin
        o_psum[o] <= PSUM_W'(tree_sum[o]);
      end
    end
  end

`ifndef SYNTHESIS
  // Check that a step multiplies with the set active as it entered
  property p_swap_takes_shadow;
    @(posedge i_clk) disable iff (!i_rst_n) i_swap |=> active_r == $past(
        shadow_r
    );
  endproperty
  a_swap_takes_shadow :
  assert property (p_swap_takes_shadow);

  property p_active_holds;
    @(posedge i_clk) disable iff (!i_rst_n) !i_swap |=> $stable(
        active_r
    );
  endproperty
  a_active_holds :
  assert property (p_active_holds);
`endif

endmodule
