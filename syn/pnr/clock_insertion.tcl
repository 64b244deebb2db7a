# Port delays from the unit's clock insertion delay

# At the top level the clock tree is balanced across units, so the registers
# that drive and take a unit's ports see about the same clock insertion delay
# as the unit's own registers. Time the ports from the clock pin of the
# register whose insertion delay is nearest the unit's mean, so that the port
# clock follows the tree at each corner and with each stage's parasitics.

# Measure the mean clock arrival at the flip-flop clock pins. The macros
# count as registers to OpenSTA but never drive or take a unit's ports, so
# their clock pins are left out.
set_propagated_clock [get_clocks clk_i]
estimate_parasitics -placement
set clock_pins {}
foreach pin [all_registers -clock_pins] {
  set cell [get_lib_cells -of_objects [get_cells -of_objects $pin]]
  if { ![get_property $cell is_memory] } {
    lappend clock_pins $pin
  }
}
if { [llength $clock_pins] == 0 } {
  error "no flip-flop clock pins to measure the clock insertion delay on"
}
set total 0.0
set earliest 1e9
set latest -1e9
foreach pin $clock_pins {
  set arrival [get_property $pin arrival_max_rise]
  set total [expr {$total + $arrival}]
  set earliest [expr {min($earliest, $arrival)}]
  set latest [expr {max($latest, $arrival)}]
}
set insertion [expr {$total / [llength $clock_pins]}]

# Pick the reference register nearest the mean
set reference ""
set reference_gap 1e9
foreach pin $clock_pins {
  set gap [expr {abs([get_property $pin arrival_max_rise] - $insertion)}]
  if { $gap < $reference_gap } {
    set reference $pin
    set reference_gap $gap
  }
}
puts [format "== clock insertion delay %.1f ps (mean of %d flip-flop clock pins, %.1f to %.1f ps)" \
  $insertion [llength $clock_pins] $earliest $latest]
puts [format "== port reference %s at %.1f ps" [get_full_name $reference] \
  [get_property $reference arrival_max_rise]]

# Set the port delays again from the reference register's clock pin
set clk_period [get_property [get_clocks clk_i] period]
set io_max [expr {$clk_period * $::env(KS_PORT_MAX_FRACTION)}]
set io_hold $::env(KS_PORT_HOLD_PS)
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk_i -reference_pin $reference $data_inputs
set_input_delay -min $io_hold -clock clk_i -reference_pin $reference $data_inputs
set_output_delay -max $io_max -clock clk_i -reference_pin $reference [all_outputs]
set_output_delay -min [expr {-$io_hold}] -clock clk_i -reference_pin $reference \
  [all_outputs]

# Repair timing here, because the flow's own repair in this step is skipped
# so that it never sees ports timed from an ideal clock
estimate_parasitics -placement
repair_timing_helper
set result [catch { detailed_placement } msg]
if { $result != 0 } {
  save_progress 4_1_error
  error "Detailed placement failed after the port delays were set: $msg"
}
check_placement -verbose
