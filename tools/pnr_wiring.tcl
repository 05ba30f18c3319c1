# Wiring check of a routed unit: laypnr -exit tools/pnr_wiring.tcl with LAYOUT_ODB set

read_db $::env(LAYOUT_ODB)
set faults [check_wiring]
puts "pnr_wiring: $faults faults"
