rtl/pnp_pkg.sv
rtl/pnp_seq_pkg.sv
rtl/pnp_seq_mul.sv
rtl/pnp_csel_add.sv
rtl/pnp_fifo.sv
rtl/pnp_seq_check.sv
rtl/pnp_seq_strip.sv
rtl/pnp_seq_payload.sv
rtl/pnp_seq_tiler.sv
rtl/pnp_seq_comp.sv
rtl/pnp_seq_sb.sv
rtl/pnp_seq.sv
dv/seq/pnp_seq_tb.sv
