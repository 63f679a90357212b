package require json

source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] timing_checks.tcl]

set flow_logs "$::env(WORK_HOME)/logs/$::env(PLATFORM)/$::env(DESIGN_NICKNAME)/$::env(FLOW_VARIANT)"
set failures {}

proc fail {message} {
  global failures
  lappend failures $message
}

proc need_file {path} {
  if {![file exists $path]} {
    puts "FAIL missing $path"
    exit 1
  }
  return $path
}

# one value of a metrics file, which must be a number
proc metric {file key} {
  set handle [open [need_file $file]]
  set text [read $handle]
  close $handle
  if {[catch {json::json2dict $text} metrics]} {
    puts "FAIL cannot parse $file"
    exit 1
  }
  if {![dict exists $metrics $key] || ![string is double -strict [dict get $metrics $key]]} {
    puts "FAIL no number for $key in $file"
    exit 1
  }
  return [dict get $metrics $key]
}

# routed design with the extracted parasitics of the final report
need_file $::env(RESULTS_DIR)/6_final.odb
need_file $::env(RESULTS_DIR)/6_final.sdc
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef [need_file $::env(RESULTS_DIR)/6_final.spef]

# nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 10} {
      puts "unrouted net [$net getName]"
    }
  }
}

set drc_errors [metric $flow_logs/5_2_route.json detailedroute__route__drc_errors]
set final_metrics $flow_logs/6_report.json
set area [metric $final_metrics finish__design__instance__area]
set die_area [metric $final_metrics finish__design__die__area]
set cells [metric $final_metrics finish__design__instance__count]
set cells_std [metric $final_metrics finish__design__instance__count__stdcell]
set macros [metric $final_metrics finish__design__instance__count__macros]

puts [format "unrouted nets            %d" $unrouted]
puts [format "router drc violations    %d" [expr {int($drc_errors)}]]
puts [format "instance area            %.0f um2" $area]
puts [format "die area                 %.0f um2" $die_area]
puts [format "instances                %d (%d standard cells, %d macros)" \
  [expr {int($cells)}] [expr {int($cells_std)}] [expr {int($macros)}]]

if {$unrouted > 0} {
  fail "$unrouted unrouted nets"
}
if {$drc_errors > 0} {
  fail "[expr {int($drc_errors)}] router drc violations"
}

# constants from tie cells have no timed path and need none
proc switching_pins {pins} {
  set result {}
  foreach pin $pins {
    if {[sta::pin_sim_logic_value $pin] ni {0 1}} {
      lappend result $pin
    }
  }
  return $result
}

proc pin_names {pins} {
  set names {}
  foreach pin $pins {
    lappend names [get_full_name $pin]
  }
  return $names
}

proc missing {names timed} {
  set result {}
  foreach name $names {
    if {![dict exists $timed $name]} {
      lappend result $name
    }
  }
  return $result
}

proc fail_missing {names what} {
  set count [llength $names]
  if {$count > 5} {
    set names [list {*}[lrange $names 0 4] ...]
  }
  if {$count > 0} {
    fail "$count $what: [join $names {, }]"
  }
}

# asynchronous pins that switch
set async_names [pin_names [switching_pins [all_registers -async_pins]]]

# endpoints without a check or a port delay. Both corners read the same sdc, so one check serves both.
puts ""
if {![endpoints_constrained]} {
  fail "unconstrained endpoints, listed by check_setup above"
} else {
  puts "unconstrained endpoints  none"
}

# worst slack and total negative slack of each corner
set worst_overall(max) ""
set worst_overall(min) ""
puts "\ncorner  check      worst slack   total negative slack   failing endpoints   timed endpoints"
foreach scene {slow fast} {
  if {[catch {get_scenes $scene} found] || [llength $found] == 0} {
    puts "FAIL no corner $scene in the design"
    exit 1
  }
  foreach {check delay async_check} {setup max recovery hold min removal} {
    set paths [find_timing_paths -path_delay $delay -scenes $scene -group_path_count 1000000 \
      -endpoint_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      puts "FAIL no $check paths at the $scene corner"
      exit 1
    }
    set timed {}
    set async_timed {}
    foreach name [list $check $async_check] {
      set worst($name) ""
      set total($name) 0.0
      set failing($name) 0
    }
    foreach path $paths {
      if {[catch {$path check_role} role]} {
        puts "FAIL no check role for a $check path at the $scene corner: $role"
        exit 1
      }
      set slack [get_property $path slack]
      set name [get_full_name [get_property $path endpoint]]
      dict set timed $name 1
      set rows [list $check]
      if {$role eq $async_check} {
        dict set async_timed $name 1
        lappend rows $async_check
      }
      foreach row $rows {
        if {$worst($row) eq "" || $slack < $worst($row)} {
          set worst($row) $slack
        }
        if {$slack < 0} {
          set total($row) [expr {$total($row) + $slack}]
          incr failing($row)
        }
      }
    }
    set count($check) [dict size $timed]
    set count($async_check) [dict size $async_timed]
    foreach row [list $check $async_check] {
      if {$worst($row) eq ""} {
        puts [format "%-6s  %-8s  %9s      %17.3f ns   %17d   %15d" $scene $row none 0.0 0 0]
        fail "no $row check timed at the $scene corner"
        continue
      }
      puts [format "%-6s  %-8s  %9.3f ns   %17.3f ns   %17d   %15d" $scene $row $worst($row) \
        $total($row) $failing($row) $count($row)]
      if {$worst($row) < 0} {
        fail "negative $row slack at the $scene corner"
      }
    }
    if {$count($async_check) > 0} {
      fail_missing [missing $async_names $async_timed] \
        "asynchronous pins without a $async_check check at the $scene corner"
    }
    fail_missing [untimed_outputs $delay $scene] "output ports without a $check check at the $scene corner"
    lappend endpoint_counts($check) $count($check)
    if {$worst_overall($delay) eq "" || $worst($check) < $worst_overall($delay)} {
      set worst_overall($delay) $worst($check)
    }
  }
}

# an endpoint timed at one corner only is unconstrained at the other
foreach check {setup hold} {
  if {[lindex $endpoint_counts($check) 0] != [lindex $endpoint_counts($check) 1]} {
    fail "$check endpoints differ between the corners ([join $endpoint_counts($check) { and }])"
  }
}

# the flow's own worst slack over both corners must agree, or the wrong data was loaded
foreach {check delay} {setup max hold min} {
  set flow_worst [metric $final_metrics finish__timing__${check}__ws]
  if {abs($flow_worst - $worst_overall($delay)) > 0.001} {
    fail [format "worst %s slack %.3f ns differs from the final report (%.3f ns)" $check \
      $worst_overall($delay) $flow_worst]
  }
}

if {[llength $failures] > 0} {
  puts ""
  foreach message $failures {
    puts "FAIL $message"
  }
  exit 1
}
puts "\nPASS"
