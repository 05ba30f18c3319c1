# Polder-NPU timing constraints

# The same file constrains the top and each unit synthesized alone, so it names
# only the clock and reset ports that every unit shares. ASAP7 works in
# picoseconds.

set clock_port i_clk
set clock_period 2500

# Port budgets, a fifth of the period on each side of a register
set input_delay_max 500
set input_delay_min 100
set output_delay_max 500
set output_delay_min -50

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

# Inputs, the synchronous reset among them
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock port_clk $data_inputs
set_input_delay -min $input_delay_min -clock port_clk $data_inputs

# Outputs; the negative minimum leaves a 50 ps hold time at the receiving register
set_output_delay -max $output_delay_max -clock port_clk [all_outputs]
set_output_delay -min $output_delay_min -clock port_clk [all_outputs]

# Timing exceptions: none. The reset is timed as a data input, and no path is
# false or multicycle.
