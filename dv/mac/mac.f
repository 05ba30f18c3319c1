rtl/pnp_pkg.sv
rtl/pnp_fp_norm.sv
rtl/pnp_mac_cell.sv
rtl/pnp_mac_group.sv
rtl/pnp_mac.sv
dv/mac/tb_pnp_mac.sv
