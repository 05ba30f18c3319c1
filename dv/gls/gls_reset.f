rtl/pnp_pkg.sv
-f dv/gls/macros.f
dv/gls/tb_gls_reset.sv
