# Unit layout constraints

current_design $::env(DESIGN_NAME)

# Clock at 425 MHz, in ps
set clk_period 2353
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# The registers that drive and take a unit's ports sit in other units of the
# same balanced clock tree, so their clock arrives about as late as this
# unit's own. Time the ports against a virtual clock whose source latency is
# the unit's clock insertion delay: zero while the clock is ideal, and the
# mean arrival at the unit's register clock pins once the tree is built
# (set by clock_insertion.tcl after clock tree synthesis).
create_clock -name clk_ports -period $clk_period
set_clock_latency -source 0 [get_clocks clk_ports]

# Give 30 percent of the period to the logic outside the unit, 5 percent at least
set io_max [expr {$clk_period * 0.30}]
set io_min [expr {$clk_period * 0.05}]

# Time every input, rst_ni included
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk_ports $data_inputs
set_input_delay -min $io_min -clock clk_ports $data_inputs

set_output_delay -max $io_max -clock clk_ports [all_outputs]
set_output_delay -min $io_min -clock clk_ports [all_outputs]
