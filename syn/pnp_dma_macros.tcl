# Macro placement of the DMA buffers

source [file join [file dirname [info script]] pnp_macro_grid.tcl]

set column_gap 0.96
set edge_margin 2.0

# Group the macros by RAM, in name order within each
set groups [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set name [$inst getName]
  regsub {\.g_macro\..*$} $name {} ram
  dict lappend groups $ram $inst
}

set macro_width 0.0
set macro_height 0.0
dict for {ram insts} $groups {
  foreach inst $insts {
    set master [$inst getMaster]
    set macro_width [expr {max($macro_width, [$master getWidth] / double($dbu))}]
    set macro_height [expr {max($macro_height, [$master getHeight] / double($dbu))}]
  }
}
set row_pitch [expr {ceil(($macro_height + $column_gap) / $track_pitch - 1e-6) * $track_pitch}]
set per_column [expr {int(($core_ury - $core_lly - 2 * $edge_margin + $row_pitch - $macro_height) / $row_pitch)}]
if {$per_column < 1} {
  error "pnp_dma_macros: the core is lower than one macro"
}

# Split each RAM into spines of two columns at most. The macros of a spine
# stand back to back, so that every pin edge faces open rows. The pins are on
# M4 at the left edge of an unmirrored macro, so the right column is mirrored.
set spines {}
dict for {ram insts} $groups {
  set insts [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $insts]
  for {set first 0} {$first < [llength $insts]} {incr first [expr {2 * $per_column}]} {
    lappend spines [lrange $insts $first [expr {$first + 2 * $per_column - 1}]]
  }
}
set spine_count [llength $spines]
puts "pnp_dma_macros: [dict size $groups] RAMs, $spine_count spines of up to\
  [expr {2 * $per_column}] macros"

# Place each spine with its left pin edge halfway between two strap pairs
set core_width [expr {$core_urx - $core_llx}]
set spine_index 0
foreach spine $spines {
  incr spine_index
  set centre [expr {$core_llx + $core_width * $spine_index / ($spine_count + 1)}]
  set gap_middle [expr {$strap_start + $strap_pair + ($strap_pitch - $strap_pair) / 2.0}]
  set steps [expr {round(($centre - $macro_width - $core_llx - $gap_middle) / $strap_pitch)}]
  set left_x [snap_down [expr {$core_llx + $gap_middle + $steps * $strap_pitch}] $track_pitch]
  set right_x [expr {$left_x + $macro_width + $back_gap}]

  set rows [expr {([llength $spine] + 1) / 2}]
  set spine_height [expr {$rows * $row_pitch - $column_gap}]
  set bottom [snap_down [expr {($core_lly + $core_ury - $spine_height) / 2.0}] $track_pitch]

  set index 0
  foreach inst $spine {
    set row [expr {$index / 2}]
    set y [expr {$bottom + $row * $row_pitch}]
    if {$index % 2 == 0} {
      set x $left_x
      set orient R0
    } else {
      set x $right_x
      set orient MY
    }
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orient
    $inst setPlacementStatus LOCKED

    # Block M5 above the pin column
    set box [$inst getBBox]
    if {$orient eq "R0"} {
      set pin_x [$box xMin]
    } else {
      set pin_x [expr {[$box xMax] - round($pin_depth * $dbu)}]
    }
    odb::dbObstruction_create $block $m5 $pin_x [$box yMin] \
      [expr {$pin_x + round($pin_depth * $dbu)}] [$box yMax]
    puts "pnp_dma_macros: [$inst getName] at $x $y $orient"
    incr index
  }
}
