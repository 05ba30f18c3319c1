rtl/pnp_pkg.sv
rtl/pnp_dma_pkg.sv
rtl/pnp_ktx_pkg.sv
rtl/pnp_seq_pkg.sv
rtl/pnp_itx_pkg.sv
rtl/pnp_fp_pkg.sv
rtl/pnp_acc_pkg.sv
rtl/pnp_vpu_pkg.sv
rtl/pnp_ram_1p.sv
rtl/pnp_ram_2p.sv
rtl/pnp_csel_add.sv
rtl/pnp_csa.sv
rtl/pnp_fp_norm.sv
rtl/pnp_fp_add.sv
rtl/pnp_fp_mul.sv
rtl/pnp_cmd_count64.sv
rtl/pnp_fifo.sv
rtl/pnp_cmd_satcount.sv
rtl/pnp_cmd.sv
rtl/pnp_dma_errq.sv
rtl/pnp_dma_ldalign.sv
rtl/pnp_dma_ldrow.sv
rtl/pnp_dma_rd.sv
rtl/pnp_dma_spr.sv
rtl/pnp_dma_spw.sv
rtl/pnp_dma_stalign.sv
rtl/pnp_dma_strow.sv
rtl/pnp_dma_walk.sv
rtl/pnp_dma_wr.sv
rtl/pnp_dma.sv
rtl/pnp_spad_arb.sv
rtl/pnp_spad_pbuf.sv
rtl/pnp_spad_wbuf.sv
rtl/pnp_spad.sv
rtl/pnp_seq_check.sv
rtl/pnp_seq_comp.sv
rtl/pnp_seq_sb.sv
rtl/pnp_seq_mul.sv
rtl/pnp_seq_strip.sv
rtl/pnp_seq_payload.sv
rtl/pnp_seq_tiler.sv
rtl/pnp_seq.sv
rtl/pnp_itx_fetch.sv
rtl/pnp_itx_window.sv
rtl/pnp_itx_lane.sv
rtl/pnp_itx_fp.sv
rtl/pnp_itx.sv
rtl/pnp_ktx_add.sv
rtl/pnp_ktx_lane.sv
rtl/pnp_ktx_fp.sv
rtl/pnp_ktx_set.sv
rtl/pnp_ktx_sum.sv
rtl/pnp_ktx.sv
rtl/pnp_mac_cell.sv
rtl/pnp_mac_group.sv
rtl/pnp_mac.sv
rtl/pnp_acc_fsum.sv
rtl/pnp_acc_fpx.sv
rtl/pnp_acc_update.sv
rtl/pnp_acc_intx.sv
rtl/pnp_acc.sv
rtl/pnp_vpu_lane.sv
rtl/pnp_vpu_pack.sv
rtl/pnp_vpu_fp_lane.sv
rtl/pnp_vpu_pool.sv
rtl/pnp_vpu_ctx.sv
rtl/pnp_vpu_bq.sv
rtl/pnp_vpu_oq.sv
rtl/pnp_vpu.sv
rtl/pnp_top.sv
