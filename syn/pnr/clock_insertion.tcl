# Port clock latency after clock tree synthesis

# Measure the mean clock arrival at the register clock pins
set_propagated_clock [get_clocks clk_i]
estimate_parasitics -placement
set clock_pins [all_registers -clock_pins]
if { [llength $clock_pins] == 0 } {
  error "no register clock pins to measure the clock insertion delay on"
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
puts [format "== clock insertion delay %.1f ps (mean of %d register clock pins, %.1f to %.1f ps)" \
  $insertion [llength $clock_pins] $earliest $latest]

# Move the port clock to the insertion delay
set_clock_latency -source $insertion [get_clocks clk_ports]

# Repair timing here, because the flow's own repair in this step is skipped
# so that it never sees ports timed against an ideal clock
estimate_parasitics -placement
repair_timing_helper
set result [catch { detailed_placement } msg]
if { $result != 0 } {
  save_progress 4_1_error
  error "Detailed placement failed after the port clock latency was set: $msg"
}
check_placement -verbose
