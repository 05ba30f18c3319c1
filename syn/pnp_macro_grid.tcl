# Track, strap and core figures shared by the macro placements

# Macro pins sit on M4 tracks only when the macro origin is on the M4 pitch in
# y and on the M5 pitch in x
set track_pitch 0.048

# A via from M4 up to M5 inside a pin leaves its M4 cover 0.011 um beyond the
# pin's inner end, closer than the 0.072 um that the macro's wide M4 blockage
# demands. Keep M5 off the track above each pin column, so that every pin is
# entered on M4 from outside the macro.
set pin_depth 0.024
set m5 [[ord::get_db_tech] findLayer M5]

# M5 straps of the platform grid: a VSS and a VDD strap every 5.4 um, starting
# 0.24 um into the core and 0.312 um wide as a pair
set strap_start 0.24
set strap_pitch 5.4
set strap_pair 0.312

# Back-to-back macros stand apart by more than the spacing of their full M1 to
# M3 blockages, by a gap that keeps the mirrored macro's pins on the M5 tracks
set back_gap 0.248

set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core_llx [expr {[$core xMin] / double($dbu)}]
set core_lly [expr {[$core yMin] / double($dbu)}]
set core_urx [expr {[$core xMax] / double($dbu)}]
set core_ury [expr {[$core yMax] / double($dbu)}]

proc snap_down {value pitch} {
  return [expr {floor($value / $pitch + 1e-6) * $pitch}]
}
