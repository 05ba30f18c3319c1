rtl/pnp_pkg.sv
rtl/pnp_ram_1p.sv
rtl/pnp_ram_2p.sv
rtl/pnp_spad_arb.sv
rtl/pnp_spad_wbuf.sv
rtl/pnp_spad_pbuf.sv
rtl/pnp_spad.sv
dv/spad/tb_pnp_spad.sv
