-f dv/cmd/cmd.f
dv/formal/pnp_cmd_props.sv
dv/formal/pnp_cmd_bind.sv
