rtl/pnp_pkg.sv
rtl/pnp_ktx_pkg.sv
rtl/pnp_fifo.sv
rtl/pnp_csel_add.sv
rtl/pnp_ktx_add.sv
rtl/pnp_csa.sv
rtl/pnp_ktx_lane.sv
rtl/pnp_ktx_fp.sv
rtl/pnp_ktx_set.sv
rtl/pnp_ktx_sum.sv
rtl/pnp_ktx.sv
dv/ktx/tb_pnp_ktx.sv
