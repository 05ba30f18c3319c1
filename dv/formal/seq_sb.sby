[tasks]
own prove_task
cover cover_task

[options]
prove_task: mode prove
prove_task: depth 4
cover_task: mode cover
cover_task: depth 12
multiclock off
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
prove_task: read_slang -D FORMAL --top pnp_seq_sb_formal pnp_pkg.sv pnp_seq_sb.sv pnp_seq_sb_props.sv pnp_seq_sb_formal.sv
cover_task: read_slang -D FORMAL -D FORMAL_COVER --top pnp_seq_sb_formal pnp_pkg.sv pnp_seq_sb.sv pnp_seq_sb_props.sv pnp_seq_sb_formal.sv
prep -top pnp_seq_sb_formal

[files]
@FORMAL_OUT@/rtl/pnp_pkg.sv
@FORMAL_OUT@/rtl/pnp_seq_sb.sv
dv/formal/pnp_seq_sb_props.sv
dv/formal/pnp_seq_sb_formal.sv
