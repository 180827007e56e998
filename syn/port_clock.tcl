# Moves the port delays onto the unit's own clock tree once it is built.
source [file join [file dirname [info script]] port_delays.tcl]

# The inputs take the earliest clock sink and the outputs the latest, the
# worse side for hold at each. Setup at the ports is then optimistic by at
# most the unit's own skew, which the file records.
proc wz_reference_tree {} {
  set clock [get_clocks core_clock]
  if {![sta::Clock_is_propagated $clock]} {
    error "core_clock is not propagated after clock-tree synthesis"
  }
  set record [open $::env(WZ_PORT_CLOCK_FILE) w]
  set sinks [all_registers -clock_pins]
  if {[llength $sinks] == 0} {
    puts $record "no clock sinks"
    close $record
    return
  }

  set earliest ""
  set latest ""
  foreach sink $sinks {
    set early [get_property $sink arrival_min_rise]
    set late [get_property $sink arrival_max_rise]
    if {$earliest eq "" || $early < $earliest_arrival} {
      set earliest $sink
      set earliest_arrival $early
    }
    if {$latest eq "" || $late > $latest_arrival} {
      set latest $sink
      set latest_arrival $late
    }
  }

  wz_input_delays [wz_timed_inputs] $earliest
  wz_output_delays [all_outputs] $latest
  foreach budget [wz_port_budgets $earliest $latest] {
    puts $record "budget $budget"
  }
  puts $record [format "sinks %d" [llength $sinks]]
  puts $record [format "inputs %s %.1f" [get_full_name $earliest] $earliest_arrival]
  puts $record [format "outputs %s %.1f" [get_full_name $latest] $latest_arrival]
  close $record
}

# Hold repair follows clock-tree synthesis in the same step, with no hook
# between them, so the flow's repair helper is wrapped to move the delays
# first.
# A layout listed in syn/run_pnr.sh with a hold buffer share passes it to
# the repair as its buffer cap.
rename repair_timing_helper wz_flow_repair_timing_helper
proc repair_timing_helper {args} {
  wz_reference_tree
  if {[env_var_exists_and_non_empty WZ_HOLD_BUFFER_PERCENT]} {
    lappend args -max_buffer_percent $::env(WZ_HOLD_BUFFER_PERCENT)
  }
  uplevel 1 [list wz_flow_repair_timing_helper {*}$args]
}
