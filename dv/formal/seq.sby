[tasks]
wino_start safety_task wino_start_trace
wino_mid safety_task wino_mid_trace
wino_late safety_task wino_late_trace
stream_start safety_task stream_start_trace
chunk_start safety_task chunk_start_trace
s2w_start safety_task s2w_start_trace
s2w_mid safety_task s2w_mid_trace
sparse_mid safety_task sparse_mid_trace
wino_late_progress progress_task wino_late_trace
wino_cover_early cover_task early wino_start_trace
wino_cover_late cover_task late wino_late_trace

[options]
safety_task: mode bmc
progress_task: mode bmc
safety_task: depth 20
cover_task: mode cover
cover_task: depth 24
progress_task: depth 24
multiclock off
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
safety_task: read_slang -D FORMAL --top pnp_seq_formal -G PROGRESS=0 pnp_pkg.sv pnp_seq_pkg.sv pnp_fifo.sv pnp_seq_mul.sv pnp_csel_add.sv pnp_seq_check.sv pnp_seq_strip.sv pnp_seq_payload.sv pnp_seq_tiler.sv pnp_seq_comp.sv pnp_seq_sb.sv pnp_seq.sv pnp_seq_shape.sv pnp_seq_props.sv pnp_seq_bind.sv pnp_seq_formal.sv
early: read_slang -D FORMAL -D FORMAL_COVER --top pnp_seq_formal -G PROGRESS=1 -G COVER_SET=1 pnp_pkg.sv pnp_seq_pkg.sv pnp_fifo.sv pnp_seq_mul.sv pnp_csel_add.sv pnp_seq_check.sv pnp_seq_strip.sv pnp_seq_payload.sv pnp_seq_tiler.sv pnp_seq_comp.sv pnp_seq_sb.sv pnp_seq.sv pnp_seq_shape.sv pnp_seq_props.sv pnp_seq_bind.sv pnp_seq_formal.sv
late: read_slang -D FORMAL -D FORMAL_COVER --top pnp_seq_formal -G PROGRESS=1 -G COVER_SET=2 pnp_pkg.sv pnp_seq_pkg.sv pnp_fifo.sv pnp_seq_mul.sv pnp_csel_add.sv pnp_seq_check.sv pnp_seq_strip.sv pnp_seq_payload.sv pnp_seq_tiler.sv pnp_seq_comp.sv pnp_seq_sb.sv pnp_seq.sv pnp_seq_shape.sv pnp_seq_props.sv pnp_seq_bind.sv pnp_seq_formal.sv
progress_task: read_slang -D FORMAL --top pnp_seq_formal -G PROGRESS=1 pnp_pkg.sv pnp_seq_pkg.sv pnp_fifo.sv pnp_seq_mul.sv pnp_csel_add.sv pnp_seq_check.sv pnp_seq_strip.sv pnp_seq_payload.sv pnp_seq_tiler.sv pnp_seq_comp.sv pnp_seq_sb.sv pnp_seq.sv pnp_seq_shape.sv pnp_seq_props.sv pnp_seq_bind.sv pnp_seq_formal.sv
prep -top pnp_seq_formal
async2sync
chformal -lower
wino_start_trace: sim -q -zinit -r wino_start.yw -w
wino_mid_trace: sim -q -zinit -r wino_mid.yw -w
wino_late_trace: sim -q -zinit -r wino_late.yw -w
stream_start_trace: sim -q -zinit -r stream_start.yw -w
chunk_start_trace: sim -q -zinit -r chunk_start.yw -w
s2w_start_trace: sim -q -zinit -r s2w_start.yw -w
s2w_mid_trace: sim -q -zinit -r s2w_mid.yw -w
sparse_mid_trace: sim -q -zinit -r sparse_mid.yw -w

[files]
@FORMAL_OUT@/rtl/pnp_pkg.sv
@FORMAL_OUT@/rtl/pnp_seq_pkg.sv
@FORMAL_OUT@/rtl/pnp_fifo.sv
@FORMAL_OUT@/rtl/pnp_seq_mul.sv
@FORMAL_OUT@/rtl/pnp_csel_add.sv
@FORMAL_OUT@/rtl/pnp_seq_check.sv
@FORMAL_OUT@/rtl/pnp_seq_strip.sv
@FORMAL_OUT@/rtl/pnp_seq_payload.sv
@FORMAL_OUT@/rtl/pnp_seq_tiler.sv
@FORMAL_OUT@/rtl/pnp_seq_comp.sv
@FORMAL_OUT@/rtl/pnp_seq_sb.sv
@FORMAL_OUT@/rtl/pnp_seq.sv
dv/formal/pnp_seq_shape.sv
dv/formal/pnp_seq_props.sv
dv/formal/pnp_seq_bind.sv
dv/formal/pnp_seq_formal.sv
wino_start_trace: @FORMAL_OUT@/prefix/wino_start.yw
wino_mid_trace: @FORMAL_OUT@/prefix/wino_mid.yw
wino_late_trace: @FORMAL_OUT@/prefix/wino_late.yw
stream_start_trace: @FORMAL_OUT@/prefix/stream_start.yw
chunk_start_trace: @FORMAL_OUT@/prefix/chunk_start.yw
s2w_start_trace: @FORMAL_OUT@/prefix/s2w_start.yw
s2w_mid_trace: @FORMAL_OUT@/prefix/s2w_mid.yw
sparse_mid_trace: @FORMAL_OUT@/prefix/sparse_mid.yw
