source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] timing_checks.tcl]
load_design 1_synth.odb 1_synth.sdc

# the reset nets have no buffers before placement, so only data pins are timed on this netlist.
set_false_path -to [all_registers -async_pins]

# first level below the top, kept as hierarchy or flattened with a dot
proc group_of {name} {
  set parts [split $name /]
  if {[llength $parts] == 1} {
    set parts [split $name .]
  }
  if {[llength $parts] > 1} {
    return [lindex $parts 0]
  }
  return "(top)"
}

proc endpoint_group {path} {
  set pin [get_property $path endpoint]
  set name [get_full_name $pin]
  if {[llength [get_ports -quiet $name]] == 0} {
    set name [string range $name 0 [expr {[string last / $name] - 1}]]
  }
  return [group_of $name]
}

proc worst_path {args} {
  set paths [find_timing_paths -path_delay max -scenes slow -group_path_count 1 {*}$args]
  if {[llength $paths] == 0} {
    return "none"
  }
  set path [lindex $paths 0]
  return [format "%8.3f  %s -> %s" [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}

# area and flops
report_design_area
puts "cells: [llength [get_cells *]]"
puts "clock gates: [llength [get_cells -quiet -filter "ref_name == sg13g2_lgcp_1" *]]"
puts "sram macros: [llength [get_cells -quiet -filter "ref_name =~ RM_IHPSG13_*" *]]"

# flops behind a clock gate of their own instance (flop RAM rows, for example)
set flop_total 0
array set flop_count {}
array set flop_gated {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  set cell [get_cells -of_objects $pin]
  if {[string match RM_IHPSG13_* [get_property $cell ref_name]]} {
    continue
  }
  incr flop_total
  set group [group_of [get_full_name $cell]]
  if {![info exists flop_count($group)]} {
    set flop_count($group) 0
    set flop_gated($group) 0
  }
  incr flop_count($group)
  foreach driver [get_pins -quiet -of_objects [get_nets -of_objects $pin] -filter "direction == output"] {
    set gate [get_cells -of_objects $driver]
    if {[get_property $gate ref_name] eq "sg13g2_lgcp_1" && [group_of [get_full_name $gate]] eq $group} {
      incr flop_gated($group)
    }
  }
}
puts "flops: $flop_total"
puts "\nflops per instance (all, behind a local clock gate)"
foreach group [lsort [array names flop_count]] {
  puts [format "  %-16s %8d %8d" $group $flop_count($group) $flop_gated($group)]
}

# the synchronized reset also reaches data logic, and its fanout of thousands of pins gives
# hundreds of nanoseconds of slew until it is buffered. High-fanout nets are buffered here in
# memory, as the flow does after placement. The netlist on disk is not changed.
repair_design -pre_placement

# setup at the slow corner
set worst_slack ""
set total_negative 0.0
set failing 0
array set worst {}
array set worst_path {}
foreach path [find_timing_paths -path_delay max -scenes slow -group_path_count 1000000 \
    -endpoint_path_count 1] {
  set group [endpoint_group $path]
  set slack [get_property $path slack]
  if {$worst_slack eq "" || $slack < $worst_slack} {
    set worst_slack $slack
  }
  if {$slack < 0} {
    set total_negative [expr {$total_negative + $slack}]
    incr failing
  }
  if {![info exists worst($group)] || $slack < $worst($group)} {
    set worst($group) $slack
    set worst_path($group) "[get_full_name [get_property $path startpoint]] -> [get_full_name [get_property $path endpoint]]"
  }
}
puts [format "\nworst setup slack (slow): %.3f ns" $worst_slack]
puts [format "total negative slack (slow): %.3f ns over %d endpoints" $total_negative $failing]

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set reg_clocks [all_registers -clock_pins]
set reg_data [all_registers -data_pins]
puts "\nworst setup slack per path class (slow)"
puts "  register to register [worst_path -from $reg_clocks -to $reg_data]"
puts "  input to register    [worst_path -from $inputs -to $reg_data]"
puts "  register to output   [worst_path -from $reg_clocks -to $outputs]"
puts "  input to output      [worst_path -from $inputs -to $outputs]"

puts "\nworst setup slack per endpoint instance (slow)"
foreach group [lsort [array names worst]] {
  puts [format "  %-16s %8.3f  %s" $group $worst($group) $worst_path($group)]
}

puts "\nworst paths (slow)"
report_checks -path_delay max -scenes slow -group_path_count 3 -endpoint_path_count 1 \
  -fields {fanout slew cap} -digits 3
report_checks -path_delay max -scenes slow -from $reg_clocks -to $reg_data -group_path_count 3 \
  -endpoint_path_count 1 -fields {fanout slew cap} -digits 3

# endpoints without a check or a port delay. The false path on the asynchronous pins above is an
# exception on a check that exists, so check_setup does not count those pins.
puts ""
set failures {}
if {![endpoints_constrained]} {
  lappend failures "unconstrained endpoints, listed by check_setup above"
}

# every output port that is not tied off has its setup and hold path
set untimed {}
foreach {delay scene} {max slow min fast} {
  foreach name [untimed_outputs $delay $scene] {
    lappend untimed "$name ($delay)"
  }
}
if {[llength $untimed] > 0} {
  lappend failures "[llength $untimed] output ports without a timed path: [join $untimed {, }]"
}

if {[llength $failures] > 0} {
  foreach message $failures {
    puts "FAIL $message"
  }
  exit 1
}
puts "unconstrained endpoints: none"
