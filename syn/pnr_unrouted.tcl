# Signal nets of a routed unit that have no wire
#
# Run with LAYOUT_ODB set to the routed database. Prints the count, and the
# first few names.

read_db $::env(LAYOUT_ODB)
set block [ord::get_db_block]

# Count nets of two or more pins without a wire
set unrouted {}
set signal_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  incr signal_nets
  set pins [expr {[$net getITermCount] + [$net getBTermCount]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}

foreach name [lrange $unrouted 0 9] {
  puts "pnr_unrouted: no wire on $name"
}
puts "pnr_unrouted: [llength $unrouted] unrouted of $signal_nets signal nets"
