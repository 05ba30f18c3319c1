dv/bfm/pnp_axi_mem.sv
dv/bfm/pnp_axi_check.sv
dv/bfm/pnp_axi_mem_tb.sv
