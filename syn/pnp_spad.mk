# Layout settings of the scratchpad

# Place the macros in spines of two columns with channels of rows between them
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))pnp_spad_macros.tcl

# A wide core, so the spines are short and many channels share the crossbar
export CORE_UTILIZATION = 55
export CORE_ASPECT_RATIO = 0.7
