// Region ownership monitor

module pnp_own_mon
  import pnp_pkg::*;
(
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic                           i_enable,
    input slot_state_e [       SLOTS-1:0] i_slot_state,
    input spad_addr_t  [       SLOTS-1:0] i_slot_lo,
    input spad_addr_t  [       SLOTS-1:0] i_slot_hi,
    input logic        [   ITX_PORTS-1:0] i_itx_valid,
    input spad_addr_t  [   ITX_PORTS-1:0] i_itx_addr,
    input logic        [   ITX_PORTS-1:0] i_itx_gnt,
    input logic        [VPU_RD_PORTS-1:0] i_vpr_valid,
    input spad_addr_t  [VPU_RD_PORTS-1:0] i_vpr_addr,
    input logic        [VPU_RD_PORTS-1:0] i_vpr_gnt,
    input logic        [VPU_WR_PORTS-1:0] i_vpw_valid,
    input spad_addr_t  [VPU_WR_PORTS-1:0] i_vpw_addr,
    input logic        [VPU_WR_PORTS-1:0] i_vpw_gnt,
    input logic        [DMA_WR_PORTS-1:0] i_dmw_valid,
    input spad_addr_t  [DMA_WR_PORTS-1:0] i_dmw_addr,
    input logic        [DMA_WR_PORTS-1:0] i_dmw_gnt,
    input logic        [DMA_RD_PORTS-1:0] i_dmr_valid,
    input spad_addr_t  [DMA_RD_PORTS-1:0] i_dmr_addr,
    input logic        [DMA_RD_PORTS-1:0] i_dmr_gnt
);

  // Activation slots; the weight and parameter slots hold buffer addresses
  localparam int unsigned ACT_SLOTS = 6;

  int unsigned failures = 0;

  // Slots whose held region contains a word
  function automatic logic [ACT_SLOTS-1:0] holders(spad_addr_t addr);
    logic [ACT_SLOTS-1:0] hit;
    for (int slot = 0; slot < ACT_SLOTS; slot++) begin
      hit[slot] = i_slot_state[slot] != SLOT_FREE && addr >= i_slot_lo[slot] &&
          addr <= i_slot_hi[slot];
    end
    return hit;
  endfunction

  // Slot masks by kind
  localparam logic [ACT_SLOTS-1:0] IN_SLOTS = 6'b000011;
  localparam logic [ACT_SLOTS-1:0] RES_SLOTS = 6'b001100;
  localparam logic [ACT_SLOTS-1:0] OUT_SLOTS = 6'b110000;

  function automatic logic [ACT_SLOTS-1:0] in_state(slot_state_e state);
    logic [ACT_SLOTS-1:0] match;
    for (int slot = 0; slot < ACT_SLOTS; slot++) begin
      match[slot] = i_slot_state[slot] == state;
    end
    return match;
  endfunction

  // Compute reads and writes need a slot of their kind handed to the user
  function automatic logic user_ok(spad_addr_t addr, logic [ACT_SLOTS-1:0] kind);
    return (holders(addr) & kind & in_state(SLOT_USER)) != '0;
  endfunction

  // DMA accesses need every holder to be of its kind and owned by the DMA
  function automatic logic dma_ok(spad_addr_t addr, logic [ACT_SLOTS-1:0] kind);
    return (holders(addr) & ~(kind & in_state(SLOT_DMA))) == '0;
  endfunction

  // Violations per requester
  logic itx_bad;
  logic vpr_bad;
  logic vpw_bad;
  logic dmw_bad;
  logic dmr_bad;
  spad_addr_t bad_addr;

  always_comb begin
    itx_bad  = 1'b0;
    vpr_bad  = 1'b0;
    vpw_bad  = 1'b0;
    dmw_bad  = 1'b0;
    dmr_bad  = 1'b0;
    bad_addr = '0;
    for (int lane = 0; lane < ITX_PORTS; lane++) begin
      if (i_itx_valid[lane] && i_itx_gnt[lane] && !user_ok(i_itx_addr[lane], IN_SLOTS)) begin
        itx_bad  = 1'b1;
        bad_addr = i_itx_addr[lane];
      end
    end
    for (int lane = 0; lane < VPU_RD_PORTS; lane++) begin
      if (i_vpr_valid[lane] && i_vpr_gnt[lane] && !user_ok(i_vpr_addr[lane], RES_SLOTS)) begin
        vpr_bad  = 1'b1;
        bad_addr = i_vpr_addr[lane];
      end
    end
    for (int lane = 0; lane < VPU_WR_PORTS; lane++) begin
      if (i_vpw_valid[lane] && i_vpw_gnt[lane] && !user_ok(i_vpw_addr[lane], OUT_SLOTS)) begin
        vpw_bad  = 1'b1;
        bad_addr = i_vpw_addr[lane];
      end
    end
    for (int lane = 0; lane < DMA_WR_PORTS; lane++) begin
      if (i_dmw_valid[lane] && i_dmw_gnt[lane] && !dma_ok(
              i_dmw_addr[lane], IN_SLOTS | RES_SLOTS
          )) begin
        dmw_bad  = 1'b1;
        bad_addr = i_dmw_addr[lane];
      end
    end
    for (int lane = 0; lane < DMA_RD_PORTS; lane++) begin
      if (i_dmr_valid[lane] && i_dmr_gnt[lane] && !dma_ok(i_dmr_addr[lane], OUT_SLOTS)) begin
        dmr_bad  = 1'b1;
        bad_addr = i_dmr_addr[lane];
      end
    end
  end

  // Ownership rules
  a_itx_in_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_enable) !itx_bad)
  else begin
    failures++;
    $error("pnp_own_mon: input transform read of word %h outside an IN slot in USER",
           $sampled(bad_addr));
  end

  a_vpu_res_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_enable) !vpr_bad)
  else begin
    failures++;
    $error("pnp_own_mon: residual read of word %h outside a RES slot in USER", $sampled(bad_addr));
  end

  a_vpu_out_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_enable) !vpw_bad)
  else begin
    failures++;
    $error("pnp_own_mon: post-processing write of word %h outside an OUT slot in USER",
           $sampled(bad_addr));
  end

  a_dma_write_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_enable) !dmw_bad)
  else begin
    failures++;
    $error("pnp_own_mon: DMA write of word %h into a slot that is not an IN or RES slot in DMA",
           $sampled(bad_addr));
  end

  a_dma_read_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_enable) !dmr_bad)
  else begin
    failures++;
    $error("pnp_own_mon: DMA read of word %h from a slot that is not an OUT slot in DMA",
           $sampled(bad_addr));
  end

endmodule
