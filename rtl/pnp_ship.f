rtl/pnp_pkg.sv
rtl/pnp_ram_1p.sv
rtl/pnp_ram_2p.sv
rtl/pnp_cmd.sv
rtl/pnp_dma.sv
rtl/pnp_spad_arb.sv
rtl/pnp_spad_wbuf.sv
rtl/pnp_spad_pbuf.sv
rtl/pnp_spad.sv
rtl/pnp_seq.sv
rtl/pnp_itx.sv
rtl/pnp_ktx_pkg.sv
rtl/pnp_ktx_set.sv
rtl/pnp_ktx_sum.sv
rtl/pnp_ktx.sv
rtl/pnp_mac.sv
rtl/pnp_acc.sv
rtl/pnp_vpu_lane.sv
rtl/pnp_vpu_pack.sv
rtl/pnp_vpu.sv
rtl/pnp_top.sv
