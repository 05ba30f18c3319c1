`verilator_config
// Package constants that some builds leave unused
lint_off -rule UNUSEDPARAM -file "*/pnp_pkg.sv"
