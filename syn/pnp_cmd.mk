# Command processor layout settings

# Repair hold once more after the clock tree, with a higher buffer cap
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))pnp_cmd_hold.tcl
