# Clock pin of the scratchpad

# Put the clock port in the middle of the top edge, so that the clock tree
# starts above the centre of the macro spines and not at a corner of the die
set block [ord::get_db_block]
set die [$block getDieArea]
set dbu [$block getDbUnitsPerMicron]
set clock_x [expr {([$die xMin] + [$die xMax]) / 2.0 / $dbu}]
set clock_y [expr {[$die yMax] / double($dbu)}]
place_pin -pin_name i_clk -layer M5 -location [list $clock_x $clock_y] -force_to_die_boundary
puts "pnp_spad_pins: i_clk at [format %.3f $clock_x] [format %.3f $clock_y]"
