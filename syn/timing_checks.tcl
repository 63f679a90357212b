# endpoints without a check or a port delay. any result but 0 or 1 means the check did not run.
proc endpoints_constrained {} {
  set constrained [check_setup -verbose -unconstrained_endpoints]
  if {$constrained ni {0 1}} {
    puts "FAIL check_setup returned \"$constrained\""
    exit 1
  }
  return $constrained
}

# switching outputs without a timed path. check_setup misses an output delay that was removed after the
# sdc was read, so each output is looked up among the timed paths.
proc untimed_outputs {delay scene} {
  set timed {}
  foreach path [find_timing_paths -to [all_outputs] -path_delay $delay -scenes $scene \
      -group_path_count 1000000 -endpoint_path_count 1] {
    dict set timed [get_full_name [get_property $path endpoint]] 1
  }
  set untimed {}
  foreach port [all_outputs] {
    set pin [sta::get_port_pin $port]
    if {[sta::pin_sim_logic_value $pin] ni {0 1} && ![dict exists $timed [get_full_name $pin]]} {
      lappend untimed [get_full_name $pin]
    }
  }
  return $untimed
}
