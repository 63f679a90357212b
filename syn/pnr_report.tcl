package require json

source $::env(SCRIPTS_DIR)/load.tcl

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

# worst slack and total negative slack of each corner
set worst_overall(max) ""
set worst_overall(min) ""
puts "\ncorner  check    worst slack   total negative slack   failing endpoints"
foreach scene {slow fast} {
  if {[catch {get_scenes $scene} found] || [llength $found] == 0} {
    puts "FAIL no corner $scene in the design"
    exit 1
  }
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -scenes $scene -group_path_count 1000000 \
      -endpoint_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      puts "FAIL no $check paths at the $scene corner"
      exit 1
    }
    set worst [get_property [lindex $paths 0] slack]
    set total 0.0
    set failing 0
    foreach path $paths {
      set slack [get_property $path slack]
      if {$slack < 0} {
        set total [expr {$total + $slack}]
        incr failing
      }
    }
    puts [format "%-6s  %-6s  %9.3f ns   %17.3f ns   %17d" $scene $check $worst $total $failing]
    if {$worst < 0} {
      fail "negative $check slack at the $scene corner"
    }
    if {$worst_overall($delay) eq "" || $worst < $worst_overall($delay)} {
      set worst_overall($delay) $worst
    }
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
