+incdir+dv/syn
rtl/pnp_ram_1p.sv
rtl/pnp_ram_2p.sv
dv/syn/pnp_ram_1p_check.sv
dv/syn/pnp_ram_2p_check.sv
dv/syn/tb_pnp_ram_map.sv
