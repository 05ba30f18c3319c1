rtl/pnp_pkg.sv
rtl/pnp_fp_pkg.sv
rtl/pnp_vpu_pkg.sv
rtl/pnp_csel_add.sv
rtl/pnp_fp_norm.sv
rtl/pnp_fp_add.sv
rtl/pnp_fp_mul.sv
rtl/pnp_vpu_lane.sv
rtl/pnp_vpu_fp_lane.sv
rtl/pnp_vpu_pack.sv
rtl/pnp_vpu_pool.sv
rtl/pnp_vpu_ctx.sv
rtl/pnp_vpu_bq.sv
rtl/pnp_vpu_oq.sv
rtl/pnp_vpu.sv
dv/vpu/tb_pnp_vpu.sv
