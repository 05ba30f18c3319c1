rtl/pnp_pkg.sv
rtl/pnp_dma_pkg.sv
rtl/pnp_ram_2p.sv
rtl/pnp_fifo.sv
rtl/pnp_csel_add.sv
rtl/pnp_dma_walk.sv
rtl/pnp_dma_ldrow.sv
rtl/pnp_dma_rd.sv
rtl/pnp_dma_ldalign.sv
rtl/pnp_dma_strow.sv
rtl/pnp_dma_stalign.sv
rtl/pnp_dma_wr.sv
rtl/pnp_dma_spr.sv
rtl/pnp_dma_spw.sv
rtl/pnp_dma_errq.sv
rtl/pnp_dma.sv
+incdir+dv/dma
dv/bfm/pnp_axi_mem.sv
dv/bfm/pnp_axi_check.sv
dv/dma/pnp_dma_tb.sv
