# Slack of a routed unit at each corner
#
# Run with LAYOUT_RESULTS (the unit's results folder), LAYOUT_SDC (the constraints
# that the layout read) and PLATFORM_DIR set, and LAYER_PARASITICS_FILE where
# the flow had one. Prints one line per corner and one on the port clock.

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

# Return the text that a report prints
proc report_text {args} {
  sta::redirect_string_begin
  {*}$args
  return [sta::redirect_string_end]
}

# Check the premise of the minimum port delays against this unit's own tree:
# the port clock launches inputs no later than the soonest arrival at the
# registers at the fast corner, and captures outputs at least the gain that
# the minimum output delays give back after the latest arrival there. That
# gain is the largest minimum output delay of the routed unit's constraints
# plus the receiving hold time of the source constraints.
set handle [open $::env(LAYOUT_SDC)]
set sdc_text [read $handle]
close $handle
set handle [open $results/6_final.sdc]
set final_sdc [read $handle]
close $handle
set out_min ""
foreach {match delay} [regexp -all -inline {\nset_output_delay ([-0-9.]+) [^\n]* -min } $final_sdc] {
  if {$out_min eq "" || $delay > $out_min} {
    set out_min $delay
  }
}
if {![regexp {\nset receive_hold ([0-9.]+)} $sdc_text -> receive_hold] || $out_min eq ""} {
  puts "pnr_corners: ports failed, no receive_hold in $::env(LAYOUT_SDC) or no minimum output delay"
  return
}
set credited_gain [expr {$out_min + $receive_hold}]
set arrivals [regexp -all -inline {\n\s*([0-9.]+)\s+([0-9.]+) latency} \
  [report_text report_clock_latency -corner BC -clock core_clk -digits 1]]
set soonest ""
set latest ""
foreach {match early late} $arrivals {
  if {$soonest eq "" || $early < $soonest} {
    set soonest $early
  }
  if {$latest eq "" || $late > $latest} {
    set latest $late
  }
}
set launch [report_text report_checks -path_delay min -corner BC -format full_clock_expanded \
  -digits 1 -from [all_inputs -no_clocks] -to [all_registers -data_pins]]
set capture [report_text report_checks -path_delay min -corner BC -format full_clock_expanded \
  -digits 1 -from [all_registers -clock_pins] -to [all_outputs]]
if {$soonest eq "" || ![regexp {([0-9.]+)\s+[0-9.]+\s+clock network delay \(ideal\)} $launch -> early] ||
    ![regexp {([0-9.]+)\s+[0-9.]+\s+clock network delay \(ideal\)} $capture -> late]} {
  puts "pnr_corners: ports failed, the port clock latency or the fast corner arrivals were not reported"
  return
}
set gain [expr {$late - $latest}]
set figures [format "port clock early %.1f late %.1f, fast corner arrivals %.1f to %.1f, gain %.1f credited %s" \
  $early $late $soonest $latest $gain $credited_gain]
if {$early > $soonest + 0.05} {
  puts "pnr_corners: ports failed, inputs launched after the soonest fast corner arrival: $figures"
} elseif {$gain < $credited_gain} {
  puts "pnr_corners: ports failed, outputs captured less than the credited gain late: $figures"
} else {
  puts "pnr_corners: ports held: $figures"
}
