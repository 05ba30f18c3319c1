rtl/pnp_pkg.sv
rtl/pnp_ram_2p.sv
rtl/pnp_acc.sv
dv/acc/tb_pnp_acc.sv
