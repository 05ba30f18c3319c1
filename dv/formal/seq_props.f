-f dv/seq/pnp_seq_tb.f
dv/formal/pnp_seq_props.sv
dv/formal/pnp_seq_bind.sv
dv/formal/pnp_seq_sb_props.sv
dv/formal/pnp_seq_sb_bind.sv
