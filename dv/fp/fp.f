rtl/pnp_fp_pkg.sv
rtl/pnp_csel_add.sv
rtl/pnp_fp_norm.sv
rtl/pnp_fp_add.sv
rtl/pnp_fp_mul.sv
dv/fp/tb_pnp_fp.sv
