# Setup and hold slack of a routed unit at each corner:
# laypnr -exit tools/pnr_corners.tcl with LAYOUT_RESULTS and PLATFORM_DIR set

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

# Read the routed unit as the final report of the flow does
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
source $::env(PLATFORM_DIR)/setRC.tcl
source [file join [file dirname [info script]] pnr_load.tcl]
read_spef $results/6_final.spef

foreach corner {WC BC} {
  set setup [format %.2f [worst_slack -max -corner $corner]]
  set hold [format %.2f [worst_slack -min -corner $corner]]
  puts "pnr_corners: $corner setup $setup hold $hold"
}
