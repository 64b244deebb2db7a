# Unit layout constraints

current_design $::env(DESIGN_NAME)

# Clock at 425 MHz, in ps
set clk_period 2353
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# Give the logic outside the unit its share of the period, set in syn/ports.mk
set io_max [expr {$clk_period * $::env(KS_PORT_MAX_FRACTION)}]
set io_min [expr {$clk_period * $::env(KS_PORT_MIN_FRACTION)}]

# Time every input, rst_ni included. While the clock is ideal the delays count
# from the clock edge. After clock tree synthesis, clock_insertion.tcl sets
# the same delays again from the clock pin of a reference register.
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk_i $data_inputs
set_input_delay -min $io_min -clock clk_i $data_inputs

set_output_delay -max $io_max -clock clk_i [all_outputs]
set_output_delay -min $io_min -clock clk_i [all_outputs]
