// Small layer of the sequencer proofs

module pnp_seq_shape
  import pnp_pkg::*;
#(
    parameter mode_e MODE = MODE_WINO2,
    parameter int unsigned IN_W = 4,
    parameter int unsigned IN_H = 3,
    parameter int unsigned IN_C = 16,
    parameter int unsigned OUT_C = 8,
    parameter int unsigned BAND = 1,
    parameter int unsigned BLOCKS = 1,
    parameter bit PAD = 1'b1,
    parameter bit RES = 1'b1,
    parameter bit STREAM = 1'b0,
    parameter bit KEEP = 1'b0,
    parameter bit STRIDE2 = 1'b0,
    parameter bit SPARSE = 1'b0
) (
    output desc_t o_desc
);

  always_comb begin
    o_desc = '0;
    o_desc.mode = MODE;
    o_desc.pad = PAD;
    o_desc.stride2 = STRIDE2;
    o_desc.sparse = SPARSE;
    o_desc.stream = STREAM;
    o_desc.keep = KEEP;
    o_desc.in_w = DIM_W'(IN_W);
    o_desc.in_h = DIM_W'(IN_H);
    o_desc.in_c = DIM_W'(IN_C);
    o_desc.out_c = DIM_W'(OUT_C);
    o_desc.band_rows = 8'(BAND);
    o_desc.blocks = 8'(BLOCKS);
    o_desc.post.res_en = RES;

    // Tensors in memory, regions placed apart in the scratchpad
    o_desc.in_addr = 40'h00_0001_0000;
    o_desc.out_addr = 40'h00_0002_0000;
    o_desc.res_addr = 40'h00_0003_0000;
    o_desc.wgt_addr = 40'h00_0004_0000;
    o_desc.par_addr = 40'h00_0005_0000;
    o_desc.in_row_pitch = 32'h100;
    o_desc.in_plane_pitch = 32'h1000;
    o_desc.out_row_pitch = 32'h100;
    o_desc.out_plane_pitch = 32'h1000;
    o_desc.res_row_pitch = 32'h100;
    o_desc.res_plane_pitch = 32'h1000;
    o_desc.in_base[0] = 16'h0000;
    o_desc.in_base[1] = 16'h0400;
    o_desc.res_base[0] = 16'h0800;
    o_desc.res_base[1] = 16'h0C00;
    o_desc.out_base[0] = 16'h1000;
    o_desc.out_base[1] = 16'h1400;
    o_desc.in_rp = 16'd16;
    o_desc.in_pp = 16'd128;
    o_desc.res_rp = 16'd16;
    o_desc.res_pp = 16'd64;
    o_desc.out_rp = 16'd16;
    o_desc.out_pp = 16'd64;
  end

endmodule
