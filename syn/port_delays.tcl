# Port delays of a layout, with the budgets of constraints.sdc
proc wz_port_clock {reference} {
  if {$reference eq ""} {
    return [list -clock [get_clocks io_clock]]
  }
  return [list -clock [get_clocks core_clock] -reference_pin $reference]
}

proc wz_input_delays {ports reference} {
  set clk_period [get_property [get_clocks core_clock] period]
  set_input_delay -max [expr {$clk_period * 0.30}] {*}[wz_port_clock $reference] $ports
  set_input_delay -min 0 {*}[wz_port_clock $reference] $ports
}

proc wz_output_delays {ports reference} {
  set clk_period [get_property [get_clocks core_clock] period]
  set_output_delay -max [expr {$clk_period * 0.30}] {*}[wz_port_clock $reference] $ports
  set_output_delay -min [expr {$clk_period * 0.05}] {*}[wz_port_clock $reference] $ports
}

# Maximum delays of the ports named for this layout in syn/port_budgets.txt,
# with the inputs taken from one clock pin and the outputs from another
proc wz_port_budgets {input_reference output_reference} {
  set clk_period [get_property [get_clocks core_clock] period]
  set table [open [file join $::env(WZ_ROOT) syn port_budgets.txt]]
  set lines [split [read $table] "\n"]
  close $table
  set applied {}
  foreach line $lines {
    if {[regexp {^\s*(#|$)} $line]} {
      continue
    }
    if {[llength $line] != 4} {
      error "unparsed line '$line' in syn/port_budgets.txt"
    }
    lassign $line layout name direction fraction
    if {$layout ne $::env(DESIGN_NICKNAME)} {
      continue
    }
    switch -- $direction {
      input {
        set candidates [all_inputs]
      }
      output {
        set candidates [all_outputs]
      }
      default {
        error "bad direction $direction in syn/port_budgets.txt"
      }
    }
    set ports {}
    foreach port $candidates {
      set port_name [get_full_name $port]
      if {$port_name eq $name || [string match "$name\\\[*" $port_name]} {
        lappend ports $port
      }
    }
    if {[llength $ports] == 0} {
      error "no $direction $name in $layout for syn/port_budgets.txt"
    }
    set delay [expr {$clk_period * $fraction}]
    if {$direction eq "input"} {
      set_input_delay -max $delay {*}[wz_port_clock $input_reference] $ports
    } else {
      set_output_delay -max $delay {*}[wz_port_clock $output_reference] $ports
    }
    lappend applied [format "%s %s %.1f" $name $direction $delay]
  }
  return $applied
}

# Timed inputs, the unit's reset included but not the top's
proc wz_timed_inputs {} {
  delete_from_list [all_inputs -no_clocks] [get_ports -quiet rst_n]
}
