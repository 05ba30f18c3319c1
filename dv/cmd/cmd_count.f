rtl/pnp_cmd_count64.sv
rtl/pnp_cmd_satcount.sv
dv/cmd/tb_pnp_cmd_count.sv
