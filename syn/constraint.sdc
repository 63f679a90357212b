set clk_period 15.625

create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty -setup 0.25 [get_clocks clk]

proc port_list {names} {
  set ports {}
  foreach name $names {
    set found [get_ports -quiet $name]
    if {[llength $found] > 0} {
      lappend ports {*}$found
    }
  }
  return $ports
}

proc constrain_inputs {ports max min} {
  if {[llength $ports] > 0} {
    set_input_delay -clock clk -max $max $ports
    set_input_delay -clock clk -min $min $ports
  }
}

proc constrain_outputs {ports max min} {
  if {[llength $ports] > 0} {
    set_output_delay -clock clk -max $max $ports
    set_output_delay -clock clk -min $min $ports
  }
}

set reset_ports [port_list {rst_ni}]
set async_inputs [port_list {bt_strobe_i bt_data_i bin_strobe_i bin_data_i}]

if {[current_design] eq "wci_top"} {
  # apb host, same clock
  set apb_inputs [port_list {paddr_i* psel_i penable_i pwrite_i pwdata_i* pstrb_i* pprot_i*}]
  set apb_outputs [port_list {prdata_o* pready_o pslverr_o}]
  constrain_inputs $apb_inputs [expr {0.4 * $clk_period}] 0.2
  constrain_outputs $apb_outputs [expr {0.4 * $clk_period}] -0.2

  # microphone, accessory, link, radio, receiver and status pins change at most once per link bit or
  # PDM edge, and inputs are sampled tens of cycles after they settle. Half a period is given to the
  # pad side so that the core paths stay single-cycle.
  set slow_inputs [port_list {pdm_data_i* tdm_data_i}]
  set slow_outputs [port_list {pdm_clk_o tdm_bclk_o tdm_fsync_o link_data_o link_active_o bin_tx_o \
    bin_active_o rcv_data_o rcv_en_o irq_o status_asleep_o status_stimulating_o status_lockout_o \
    status_strategy_o*}]
  constrain_inputs $slow_inputs [expr {0.5 * $clk_period}] 0.0
  constrain_outputs $slow_outputs [expr {0.5 * $clk_period}] 0.0

  # reset assertion is asynchronous and release is retimed by the reset synchronizer, so the raw
  # pin has no timed path. The synchronized reset is timed inside every unit.
  constrain_inputs $reset_ports 0.0 0.0
  set_false_path -from $reset_ports
} else {
  # unit outputs come almost all from flops and unit inputs from flops of a neighbour, and the top
  # adds only wiring. A unit alone gives 30 % of the period to the far side of each port, which
  # leaves 40 % for a combinational path through the unit (busy_o from a tick strobe). The rst_ni of
  # a unit is the output of the reset synchronizer, released on a clock edge, so it is timed like
  # the other inputs, its recovery and removal checks included.
  set unit_inputs {}
  foreach port [all_inputs] {
    if {[get_name $port] ni {clk_i bt_strobe_i bt_data_i bin_strobe_i bin_data_i}} {
      lappend unit_inputs $port
    }
  }
  constrain_inputs $unit_inputs [expr {0.3 * $clk_period}] 0.2
  constrain_outputs [all_outputs] [expr {0.3 * $clk_period}] -0.2
}

# the back-telemetry and binaural radio pins are asynchronous, and each pair enters one two-stage
# synchronizer together. A max delay keeps the routes short, so their skew stays far below one bit time.
if {[llength $async_inputs] > 0} {
  constrain_inputs $async_inputs 0.0 0.0
  set_max_delay 5.0 -from $async_inputs
  set_false_path -hold -from $async_inputs
}
