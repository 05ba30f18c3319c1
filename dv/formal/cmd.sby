[tasks]
ring2 safety_task
ring4 safety_task
progress2 progress_task
progress4 progress_task
cover4 cover_task

[options]
safety_task: mode prove
safety_task: depth 8
progress_task: mode bmc
progress_task: depth 32
cover_task: mode cover
cover_task: depth 30
multiclock off
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
ring2: read_slang -D FORMAL --top pnp_cmd_formal -G RING_LOG=1 -G PROGRESS=0 pnp_pkg.sv pnp_fifo.sv pnp_cmd_count64.sv pnp_cmd_satcount.sv pnp_cmd.sv pnp_cmd_props.sv pnp_cmd_formal.sv
ring4: read_slang -D FORMAL --top pnp_cmd_formal -G RING_LOG=2 -G PROGRESS=0 pnp_pkg.sv pnp_fifo.sv pnp_cmd_count64.sv pnp_cmd_satcount.sv pnp_cmd.sv pnp_cmd_props.sv pnp_cmd_formal.sv
cover4: read_slang -D FORMAL -D FORMAL_COVER --top pnp_cmd_formal -G RING_LOG=2 -G PROGRESS=0 pnp_pkg.sv pnp_fifo.sv pnp_cmd_count64.sv pnp_cmd_satcount.sv pnp_cmd.sv pnp_cmd_props.sv pnp_cmd_formal.sv
progress2: read_slang -D FORMAL --top pnp_cmd_formal -G RING_LOG=1 -G PROGRESS=1 pnp_pkg.sv pnp_fifo.sv pnp_cmd_count64.sv pnp_cmd_satcount.sv pnp_cmd.sv pnp_cmd_props.sv pnp_cmd_formal.sv
progress4: read_slang -D FORMAL --top pnp_cmd_formal -G RING_LOG=2 -G PROGRESS=1 pnp_pkg.sv pnp_fifo.sv pnp_cmd_count64.sv pnp_cmd_satcount.sv pnp_cmd.sv pnp_cmd_props.sv pnp_cmd_formal.sv
prep -top pnp_cmd_formal

[files]
@FORMAL_OUT@/rtl/pnp_pkg.sv
@FORMAL_OUT@/rtl/pnp_fifo.sv
@FORMAL_OUT@/rtl/pnp_cmd_count64.sv
@FORMAL_OUT@/rtl/pnp_cmd_satcount.sv
@FORMAL_OUT@/rtl/pnp_cmd.sv
dv/formal/pnp_cmd_props.sv
dv/formal/pnp_cmd_formal.sv
