rtl/pnp_pkg.sv
rtl/pnp_itx_pkg.sv
rtl/pnp_fifo.sv
rtl/pnp_itx_fetch.sv
rtl/pnp_itx_window.sv
rtl/pnp_csel_add.sv
rtl/pnp_itx_lane.sv
rtl/pnp_itx_fp.sv
rtl/pnp_itx.sv
dv/itx/tb_pnp_itx.sv
