# Synthesis of one block for ASAP7 at the slow corner
#
# gatesyn tools/synth.tcl TOP OUT_DIR SDC FILE_LIST THREADS MEMORY_MAX_BITS [KEPT_MODULES] [PARAMETERS]
# Writes OUT_DIR/TOP.v and the reports beside it. KEPT_MODULES, a list in one
# word, are built apart with the ports of their text and timed together with the
# rest. Without it the block is built flat, with the stages for eqcheck.
# PARAMETERS, pairs of name and value in one word, are set on TOP.

lassign $argv top out_dir sdc file_list threads memory_max_bits kept_modules parameters
set platform $env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set macros {fakeram_256x128 fakeram_256x64 fakeram7_256x256 fakeram7_64x256
  fakeregfile_64x64 fakeregfile_128x64}

file mkdir $out_dir
set_thread_count $threads

# Read the slow-corner cells, then the macros, whose units in ns come second
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $lib_dir/asap7sc7p5t_$group
}
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}

# Read the layout views for the wire estimate
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef $platform/lef/$macro.lef
}
flow_source $platform/setRC.tcl

# Aim every build at 94% of the period. gatesyn trades spare time for area and
# leaves a path a little late where the last picoseconds cost much area, and its
# timing of the whole design across the unit borders counts long wires in full:
# that timing came out up to 150 ps harsher than the units' own estimates. The
# margin is taken in synthesis only. The estimate states for each module the
# time that the aim leaves unused (6% of the period when built flat, less for a
# unit built apart), and each module's slacks are read with its own share given
# back, so every slack counts against the full period of the constraints.
set aim 0.94
set_layout_estimate -figures [list aim $aim]

# Leave out the cells that the platform bars
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}

# Read the design with the RAM wrappers on macros
set sources {}
set handle [open $file_list r]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line]} {
    lappend sources $line
  }
}
close $handle
if {$kept_modules ne ""} {
  set_keep_hierarchy -ports {*}$kept_modules
}
if {[llength $parameters] % 2 != 0} {
  puts "synthesis: parameters '$parameters' are not pairs of name and value"
  exit 1
}
set parameter_options {}
foreach {name value} $parameters {
  lappend parameter_options -parameter $name=$value
}
read_rtl -top $top -define PNP_ASAP7_MACROS -ignore_assertions {*}$parameter_options {*}$sources
set_design_rules -same_polarity -no_loops
set_memory_limit $memory_max_bits
set_reset_inputs i_rst_n

# Constrain, build and report
read_sdc $sdc

if {$kept_modules eq ""} {
  synthesize -stages $out_dir/stages
} else {
  synthesize
}
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
if {$kept_modules ne ""} {
  report_borders > $out_dir/borders.txt
}
report_memories > $out_dir/memories.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 20 -format end > $out_dir/endpoints.txt
report_checks -path_count 5 > $out_dir/paths.txt
write_netlist $out_dir/$top.v

# Take each module's unused share and the worst slack of its paths in the layout
# estimate, which buffers wide nets as layout will
set module_share [dict create]
set module_slack [dict create]
set handle [open $out_dir/estimate.txt r]
set module ""
foreach line [split [read $handle] "\n"] {
  if {[regexp {^Module (\S+): } $line -> module]} {
    if {![regexp {of which the aim leaves ([0-9.]+) unused$} $line -> share]} {
      puts "synthesis: no unused share of the period for $module in $out_dir/estimate.txt"
      exit 1
    }
    dict set module_share $module $share
    continue
  }
  if {[regexp {^Path from .* slack (-?[0-9.]+)$} $line -> slack]} {
    if {![dict exists $module_share $module]} {
      puts "synthesis: a path of $out_dir/estimate.txt comes before its module's share"
      exit 1
    }
    set slack [format %.3f [expr {$slack + [dict get $module_share $module]}]]
    if {![dict exists $module_slack $module] || $slack < [dict get $module_slack $module]} {
      dict set module_slack $module $slack
    }
  }
}
close $handle
set estimate_slack ""
dict for {module slack} $module_slack {
  if {$estimate_slack eq "" || $slack < $estimate_slack} {
    set estimate_slack $slack
  }
}
set ideal_slack [format %.1f [worst_slack -max]]

# Pick cells and area out of the results
set handle [open $out_dir/results.txt r]
set results [read $handle]
close $handle
regexp -line {^cells ([0-9]+)$} $results -> cells
regexp -line {^area ([0-9.]+)$} $results -> area

# Write the summary and fail on a missing or negative slack
set summary "$top cells $cells area $area slack $estimate_slack unbuffered_slack $ideal_slack"
set handle [open $out_dir/summary.txt w]
puts $handle $summary
puts "synthesis: $summary"

# Give each kept module its cells, its area with macros, and the worst slack of
# the estimate's paths that run through it
if {$kept_modules ne ""} {
  set module_cells [dict create]
  set module_area [dict create]
  set handle_cells [open $out_dir/cells.txt r]
  set module ""
  foreach line [split [read $handle_cells] "\n"] {
    if {[regexp {^=== (\S+) ===$} $line -> module]} {
      continue
    }
    if {$module ne "" && ![dict exists $module_cells $module] &&
        [regexp {^\s+([0-9]+)\s+([0-9.]+) cells$} $line -> count size]} {
      dict set module_cells $module $count
      dict set module_area $module $size
    }
  }
  close $handle_cells
  if {[dict exists $module_slack $top]} {
    set line "top $top slack [dict get $module_slack $top] unused [dict get $module_share $top]"
    puts $handle $line
    puts "synthesis: $line"
  }
  foreach module $kept_modules {
    foreach {name table} [list cells $module_cells area $module_area] {
      if {![dict exists $table $module]} {
        puts "synthesis: no $name for the kept module $module"
        close $handle
        exit 1
      }
    }
    set slack none
    if {[dict exists $module_slack $module]} {
      set slack [dict get $module_slack $module]
    }
    set share none
    if {[dict exists $module_share $module]} {
      set share [dict get $module_share $module]
    }
    set line "unit $module cells [dict get $module_cells $module] area\
      [dict get $module_area $module] slack $slack unused $share"
    puts $handle $line
    puts "synthesis: $line"
  }
}
close $handle
if {$estimate_slack eq ""} {
  puts "synthesis: $top has no timed path in the estimate"
  exit 1
}
if {$estimate_slack < 0} {
  puts "synthesis: $top misses the clock by [expr {-$estimate_slack}] ps"
  exit 1
}
