rtl/pnp_pkg.sv
rtl/pnp_fifo.sv
rtl/pnp_cmd_count64.sv
rtl/pnp_cmd_satcount.sv
rtl/pnp_cmd.sv
+incdir+dv/cmd
dv/cmd/tb_pnp_cmd.sv
