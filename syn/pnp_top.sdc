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

# The layout gives the virtual clock one latency for both corners: its early
# latency is the soonest arrival of the clock at this unit's registers at the
# fast corner, and its late latency lies among the arrivals at the slow
# corner. An input is therefore launched for the hold check no later than a
# neighbour with a tree like this one launches at the fast corner, and its
# minimum delay takes no tree difference. An output is captured for the hold
# check at the late latency, while such a neighbour captures at most at its
# latest fast-corner arrival, so every minimum output delay gives back 60 ps
# of that difference. The layout check fails a unit whose early latency is
# later than its soonest fast-corner arrival, or whose late latency comes less
# than the gain after its latest fast-corner arrival.
set fast_tree_gain 60

# Units whose trees differ from that figure give back their own. The command
# processor's tree is the shallowest, and its late latency lies only 53 ps
# after its latest fast-corner arrival. The accumulator's lies 130 to 194 ps
# after it in four layouts, and at 60 ps its outputs needed more hold
# buffers than the router kept within hold.
set unit_tree_gain {pnp_cmd 50 pnp_acc 120}
foreach {unit gain} $unit_tree_gain {
  if {[current_design] eq $unit} {
    set fast_tree_gain $gain
  }
}

# Fast corner figures of the library. The shortest clock-to-output of a
# register is 32.2 ps (DFFHQNx1 at its least load and slew), and a sending
# register's output wire adds at least 3 ps. The largest hold time is the
# macros' 50 ps, above the registers' 33.8 ps.
set send_min 35
set receive_hold 50

# Port groups: ports, maximum and minimum delay of inputs, then of outputs.
# Maximum delays leave a fifth of the period to the neighbour on each side.
#  reset       synchronous reset from the reset synchronizer's register
#  apb         APB bridge of the SoC, which registers its requests and takes
#              PRDATA, PREADY and PSLVERR into registers
#  axi         register slice of the interconnect on every channel
#  irq         interrupt controller, which registers the level interrupts
#  unit        another unit of this block, when a unit is built alone
set min_in $send_min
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
