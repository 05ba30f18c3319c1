+incdir+dv/acc
rtl/pnp_pkg.sv
rtl/pnp_fp_pkg.sv
rtl/pnp_acc_pkg.sv
rtl/pnp_ram_2p.sv
rtl/pnp_fp_norm.sv
rtl/pnp_csel_add.sv
rtl/pnp_csa.sv
rtl/pnp_fp_add.sv
rtl/pnp_acc_fsum.sv
rtl/pnp_acc_fpx.sv
rtl/pnp_acc_update.sv
rtl/pnp_acc_intx.sv
rtl/pnp_acc.sv
dv/acc/tb_pnp_acc.sv
