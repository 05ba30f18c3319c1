+define+PNP_ASAP7_MACROS
+incdir+dv/syn
rtl/pnp_ram_1p.sv
rtl/pnp_ram_2p.sv
dv/macros/fakeram_256x128.sv
dv/macros/fakeram_256x64.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeregfile_128x64.sv
dv/syn/pnp_ram_1p_check.sv
dv/syn/pnp_ram_2p_check.sv
dv/syn/tb_pnp_ram_map.sv
