# Polder-NPU timing constraints

# The same file constrains the top and each unit synthesized or laid out alone.
# ASAP7 works in picoseconds.

set clock_port i_clk
set clock_period 2500

# Clock
create_clock -name core_clk -period $clock_period [get_ports $clock_port]
set_clock_uncertainty -setup 50 [get_clocks core_clk]
set_clock_uncertainty -hold 20 [get_clocks core_clk]

# Port delays count from the clock at the neighbouring registers, not at the
# clock port, so they are given on a virtual clock of the same period. The
# layout gives it the latency of the clock tree; without that, every input
# would need the whole tree depth in hold buffers.
create_clock -name port_clk -period $clock_period
set_clock_uncertainty -setup 50 [get_clocks port_clk]
set_clock_uncertainty -hold 20 [get_clocks port_clk]

# The layout gives the virtual clock the slow corner's tree latency at both
# corners, while the neighbour's tree, like this one, is about half as deep at
# the fast corner: 137 ps against 72 ps in the layout of the command processor,
# whose tree is the shallowest of the units. Every minimum delay gives back
# 60 ps, so that hold is checked against the neighbour's fast-corner clock and
# not against a clock that arrives late. Deeper trees gain more than this.
set fast_tree_gain 60

# Hold time of a receiving register at the fast corner, which covers the
# library's registers up to 32 ps at the slowest data slews, and the shortest
# clock-to-output and wire of a sending register there
set receive_hold 30
set send_min 100

# Port groups: ports, maximum and minimum delay of inputs, then of outputs.
# Maximum delays leave a fifth of the period to the neighbour on each side.
#  reset       synchronous reset from the reset synchronizer's register
#  apb         APB bridge of the SoC, which registers its requests and takes
#              PRDATA, PREADY and PSLVERR into registers
#  axi         register slice of the interconnect on every channel
#  irq         interrupt controller, which registers the level interrupts
#  unit        another unit of this block, when a unit is built alone
set min_in [expr {$send_min - $fast_tree_gain}]
set min_out [expr {$fast_tree_gain - $receive_hold}]
set port_groups [list \
  [list reset i_rst_n 500 $min_in 500 $min_out] \
  [list apb {i_apb_* o_apb_*} 500 $min_in 500 $min_out] \
  [list axi {i_axi_* o_axi_*} 500 $min_in 500 $min_out] \
  [list irq {o_irq_*} 500 $min_in 500 $min_out] \
]
set unit_delays [list 500 $min_in 500 $min_out]

# Apply the unit figures to every port, then each group's own
lassign $unit_delays in_max in_min out_max out_min
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $in_max -clock port_clk $data_inputs
set_input_delay -min $in_min -clock port_clk $data_inputs
set_output_delay -max $out_max -clock port_clk [all_outputs]
set_output_delay -min $out_min -clock port_clk [all_outputs]

foreach group $port_groups {
  lassign $group name patterns in_max in_min out_max out_min
  foreach pattern $patterns {
    set ports [get_ports -quiet $pattern]
    if {[llength $ports] == 0} {
      continue
    }
    if {[string match i_* $pattern]} {
      set_input_delay -max $in_max -clock port_clk $ports
      set_input_delay -min $in_min -clock port_clk $ports
    } else {
      set_output_delay -max $out_max -clock port_clk $ports
      set_output_delay -min $out_min -clock port_clk $ports
    }
  }
}

# Timing exceptions: none. The reset is timed as a data input, and no path is
# false or multicycle.
