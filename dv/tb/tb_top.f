+define+PNP_OWN_MON
-f rtl/pnp_ship.f
dv/bfm/pnp_axi_mem.sv
dv/bfm/pnp_axi_check.sv
dv/bfm/pnp_apb_bfm.sv
dv/bfm/pnp_own_mon.sv
dv/tb/pnp_wset_mon.sv
dv/tb/tb_top.sv
