rtl/pnp_pkg.sv
rtl/pnp_vpu_lane.sv
rtl/pnp_vpu_pack.sv
rtl/pnp_vpu.sv
dv/vpu/tb_pnp_vpu.sv
