# Tool commands of the flow. Everything that names a vendor tool lives here.

# Simulator: compile and run one testbench. $(1) file list, $(2) top, $(3) seed,
# $(4) module started from a random two-state value, $(5) plusargs.
SIM_CMD = poppy sim -f {filelist} --top {top} --seed {seed} --two-state=random:{seed} --two-state-module {dut} {args}

# Synthesis lint of the whole design: latches, loops, undriven and multiply driven nets
ELAB_CMD = gatesyn lint --top pnp_top --rules chip --no-latches -f
