# Layout settings of the scratchpad

# Lay out a quarter of the scratchpad banks and of the weight buffer
export VERILOG_TOP_PARAMS = LINES 1024 WBUF_WORDS 1024

# Place the macros in spines of two columns with channels of rows between them
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))pnp_spad_macros.tcl
export IO_CONSTRAINTS = $(dir $(DESIGN_CONFIG))pnp_spad_pins.tcl

# A wide core, so the spines are short and many channels share the crossbar.
# Each channel faces the read-data pins of two spines, which filled the
# channels at 55%, so the channels are widened.
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 0.7

# Repair hold with a wide margin. Register paths into the macros, whose
# Liberty gives a 50 ps hold time at both corners, lost up to 16 ps of hold
# slack at the fast corner between global and detailed routing.
export HOLD_SLACK_MARGIN = 50
