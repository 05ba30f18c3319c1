rtl/pnp_fp_pkg.sv
rtl/pnp_csel_add.sv
rtl/pnp_fp_norm.sv
rtl/pnp_fp_add.sv
rtl/pnp_fp_mul.sv
dv/fp/pnp_fp_norm_wrap.sv
