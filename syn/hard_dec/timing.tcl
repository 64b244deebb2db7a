# Hard decoder timing after synthesis

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set scene WC
set shown 5
set report_file $::env(REPORTS_DIR)/timing_paths.rpt

# Name a path end by its register or port, without bit or copy indices
proc signal_key {pin} {
  set name [get_full_name $pin]
  regsub {/[^/]*$} $name {} name
  regsub {\$_.*$} $name {} name
  regsub -all {\[[0-9]+\]} $name {} name
  return $name
}

# Find a path end by name
proc get_pins_or_ports {name} {
  set found [get_pins -quiet $name]
  if {[llength $found] == 0} {
    set found [get_ports $name]
  }
  return $found
}

# Collect the worst path to every endpoint
set ends [find_timing_paths -path_delay max -scenes $scene \
  -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]

# Sum slack over the endpoints
set worst 0.0
set total 0.0
set failing 0
foreach path_end $ends {
  set slack [get_property $path_end slack]
  if {$slack < 0.0} {
    set total [expr {$total + $slack}]
    incr failing
  }
  if {$slack < $worst} {
    set worst $slack
  }
}

# Count cells and macros
set cells [get_cells *]
set macros {}
foreach cell $cells {
  set master [get_name [get_lib_cells -of_objects $cell]]
  if {[string match fake* $master]} {
    dict incr macros $master
  }
}

puts "== summary"
puts [format "scene %s, %d endpoints, %d failing" $scene [llength $ends] $failing]
puts [format "worst negative slack %.1f ps" $worst]
puts [format "total negative slack %.1f ps" $total]
puts [format "worst slack %.1f ps" [get_property [lindex $ends 0] slack]]
puts "cells [llength $cells]"
report_design_area
dict for {name count} $macros {
  puts "macro $name x $count"
}

# Pick the worst path of each distinct start and end signal pair
set seen {}
set picked {}
foreach path_end $ends {
  set start [get_property $path_end startpoint]
  set end [get_property $path_end endpoint]
  set key "[signal_key $start] [signal_key $end]"
  if {[dict exists $seen $key]} {
    continue
  }
  dict set seen $key 1
  lappend picked $path_end
  if {[llength $picked] == $shown} {
    break
  }
}

# Print them briefly, before report_checks frees the path ends
puts "== worst paths"
set rank 0
set pairs {}
foreach path_end $picked {
  incr rank
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  set points [get_property $path_end points]
  set arrival [get_property [lindex $points end] arrival]
  puts [format "%d slack %.1f arrival %.1f stages %d" $rank \
    [get_property $path_end slack] $arrival [expr {([llength $points] - 2) / 2}]]
  puts "  from $start"
  puts "  to   $end"
  lappend pairs $start $end
}

# Write them in full
file delete $report_file
foreach {start end} $pairs {
  report_checks -path_delay max -scenes $scene -from [get_pins_or_ports $start] \
    -to [get_pins_or_ports $end] -fields {fanout cap slew} -digits 1 >> $report_file
}
