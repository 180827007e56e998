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
  set_input_delay -min [expr {$clk_period * 0.05}] {*}[wz_port_clock $reference] $ports
}

proc wz_output_delays {ports reference} {
  set clk_period [get_property [get_clocks core_clock] period]
  set_output_delay -max [expr {$clk_period * 0.30}] {*}[wz_port_clock $reference] $ports
  set_output_delay -min [expr {$clk_period * 0.05}] {*}[wz_port_clock $reference] $ports
}

# Timed inputs, the unit's reset included but not the top's
proc wz_timed_inputs {} {
  delete_from_list [all_inputs -no_clocks] [get_ports -quiet rst_n]
}
