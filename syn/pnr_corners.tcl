# Slack of a routed unit at each corner
#
# Run with LAYOUT_RESULTS (the unit's results folder) and PLATFORM_DIR set, and
# LAYER_PARASITICS_FILE where the flow had one. Prints one line per corner.

set results $::env(LAYOUT_RESULTS)
set lib_dir $::env(PLATFORM_DIR)/lib/NLDM
set macros {fakeram_256x128 fakeram_256x64 fakeram7_256x256 fakeram7_64x256
  fakeregfile_64x64 fakeregfile_128x64}

# Read each corner's cells; the macros have one corner, used at both
define_corners WC BC
foreach {corner process} {WC SS BC FF} {
  foreach group {AO_RVT_@_nldm_211120.lib.gz INVBUF_RVT_@_nldm_220122.lib.gz
    OA_RVT_@_nldm_211120.lib.gz SEQ_RVT_@_nldm_220123.lib SIMPLE_RVT_@_nldm_211120.lib.gz} {
    read_liberty -corner $corner $lib_dir/asap7sc7p5t_[string map [list @ $process] $group]
  }
  foreach macro $macros {
    read_liberty -corner $corner $lib_dir/$macro.lib
  }
}

# Read the routed unit as the flow's final report does
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
if {[info exists ::env(LAYER_PARASITICS_FILE)] && $::env(LAYER_PARASITICS_FILE) ne ""} {
  source $::env(LAYER_PARASITICS_FILE)
} else {
  source $::env(PLATFORM_DIR)/setRC.tcl
}
read_spef $results/6_final.spef

# Report the worst setup and hold slack of each corner
foreach corner {WC BC} {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts "pnr_corners: $corner setup $setup hold $hold"
}
