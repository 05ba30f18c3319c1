# Macro placement of the scratchpad

source [file join [file dirname [info script]] pnp_macro_grid.tcl]

set row_gap 0.96
set edge_margin 4.0

proc to_um {value} {
  return [expr {$value / double([[ord::get_db_tech] getDbUnitsPerMicron])}]
}

# Group the macros by RAM
set groups [dict create]
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  regsub {\.g_macro\..*$} [$inst getName] {} ram
  dict lappend groups $ram $inst
}

# Pack whole RAMs of one macro kind into spines of two columns at most. The
# macros of a spine stand back to back, so that every pin edge faces a channel
# of rows. The pins are on M4 at the left edge of an unmirrored macro, so the
# right column is mirrored.
set spines {}
set spine {}
set spine_master ""
set spine_capacity 0
foreach ram [lsort -dictionary [dict keys $groups]] {
  set named {}
  foreach inst [dict get $groups $ram] {
    lappend named [list [$inst getName] $inst]
  }
  set insts {}
  foreach pair [lsort -dictionary -index 0 $named] {
    lappend insts [lindex $pair 1]
  }
  set master [[lindex $insts 0] getMaster]
  set height [to_um [$master getHeight]]
  set row_pitch [expr {ceil(($height + $row_gap) / $track_pitch - 1e-6) * $track_pitch}]
  set per_column [expr {int(($core_ury - $core_lly - 2 * $edge_margin + $row_gap) / $row_pitch)}]
  if {$per_column < 1} {
    error "pnp_spad_macros: the core is lower than one [$master getName]"
  }
  set capacity [expr {2 * $per_column}]
  if {$spine ne "" && ($master ne $spine_master ||
      [llength $spine] + [llength $insts] > $spine_capacity)} {
    lappend spines [list $spine_master $spine]
    set spine {}
  }
  set spine_master $master
  set spine_capacity $capacity
  foreach inst $insts {
    lappend spine $inst
    if {[llength $spine] == $capacity} {
      lappend spines [list $spine_master $spine]
      set spine {}
    }
  }
}
if {$spine ne ""} {
  lappend spines [list $spine_master $spine]
}

# Share the free width out as equal channels
set spine_widths {}
set used_width 0.0
foreach entry $spines {
  lassign $entry master insts
  set width [to_um [$master getWidth]]
  if {[llength $insts] > 1} {
    set width [expr {2 * $width + $back_gap}]
  }
  lappend spine_widths $width
  set used_width [expr {$used_width + $width}]
}
set spine_count [llength $spines]
set channel [expr {($core_urx - $core_llx - $used_width) / ($spine_count + 1)}]
puts "pnp_spad_macros: [dict size $groups] RAMs in $spine_count spines,\
  channels of [format %.1f $channel] um"
if {$channel < 8.0} {
  error "pnp_spad_macros: the core is too narrow for the channels"
}

# Place each spine with its left pin edge halfway between two strap pairs
set gap_middle [expr {$strap_start + $strap_pair + ($strap_pitch - $strap_pair) / 2.0}]
set left_edge [expr {$core_llx + $channel}]
foreach entry $spines width $spine_widths {
  lassign $entry master insts
  set macro_width [to_um [$master getWidth]]
  set height [to_um [$master getHeight]]
  set row_pitch [expr {ceil(($height + $row_gap) / $track_pitch - 1e-6) * $track_pitch}]
  set steps [expr {round(($left_edge - $core_llx - $gap_middle) / $strap_pitch)}]
  set left_x [snap_down [expr {$core_llx + $gap_middle + $steps * $strap_pitch}] $track_pitch]
  set right_x [expr {$left_x + $macro_width + $back_gap}]

  set rows [expr {([llength $insts] + 1) / 2}]
  set spine_height [expr {$rows * $row_pitch - $row_gap}]
  set bottom [snap_down [expr {($core_lly + $core_ury - $spine_height) / 2.0}] $track_pitch]

  set index 0
  foreach inst $insts {
    set y [expr {$bottom + ($index / 2) * $row_pitch}]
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
    incr index
  }
  puts "pnp_spad_macros: [llength $insts] [$master getName] at x [format %.3f $left_x]"
  set left_edge [expr {$left_edge + $width + $channel}]
}
