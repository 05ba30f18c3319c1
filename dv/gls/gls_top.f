+define+PNP_NETLIST
rtl/pnp_pkg.sv
-f dv/gls/macros.f
dv/bfm/pnp_axi_mem.sv
dv/bfm/pnp_axi_check.sv
dv/bfm/pnp_apb_bfm.sv
