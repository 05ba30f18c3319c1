// DMA scratchpad write port sharing

module pnp_dma_spw
  import pnp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic [1:0] i_valid,
    input logic [1:0][1:0] i_en,
    input spad_addr_t [1:0][1:0] i_addr,
    input spad_word_t [1:0][1:0] i_data,
    output logic [1:0] o_ready,
    output logic [DMA_WR_PORTS-1:0] o_spw_valid,
    output spad_addr_t [DMA_WR_PORTS-1:0] o_spw_addr,
    output spad_word_t [DMA_WR_PORTS-1:0] o_spw_data,
    input logic [DMA_WR_PORTS-1:0] i_spw_gnt
);

  logic lock_r;
  logic owner_r;
  logic last_r;
  logic [1:0] done_r;

  logic sel;
  logic [1:0] done_eff;
  logic [1:0] present;
  logic all_done;

  // Hold partial grants, else alternate
  always_comb begin
    if (lock_r) begin
      sel = owner_r;
    end else if (i_valid[0] && i_valid[1]) begin
      sel = !last_r;
    end else begin
      sel = i_valid[1];
    end
  end

  assign done_eff = lock_r ? done_r : 2'b00;
  assign present  = {2{i_valid[sel]}} & i_en[sel] & ~done_eff;
  assign all_done = i_valid[sel] && ((~i_en[sel] | done_eff | (i_spw_gnt & present)) == 2'b11);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_r  <= 1'b0;
      owner_r <= 1'b0;
      last_r  <= 1'b0;
      done_r  <= 2'b00;
    end else if (all_done) begin
      lock_r <= 1'b0;
      last_r <= sel;
      done_r <= 2'b00;
    end else if (i_valid[sel]) begin
      lock_r  <= 1'b1;
      owner_r <= sel;
      done_r  <= done_eff | (i_spw_gnt & present);
    end
  end

  always_comb begin
    o_ready = 2'b00;
    o_ready[sel] = all_done;
  end

  assign o_spw_valid = present;
  assign o_spw_addr  = i_addr[sel];
  assign o_spw_data  = i_data[sel];

  assert property (@(posedge i_clk) disable iff (!i_rst_n) lock_r |-> i_valid[owner_r])
  else $error("pnp_dma_spw: locked request withdrawn");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_spw_gnt & ~o_spw_valid) == '0)
  else $error("pnp_dma_spw: grant without a request");

endmodule
