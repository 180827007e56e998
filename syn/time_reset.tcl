# Times a unit's reset release from the floorplan on. The top's own reset is
# asynchronous and only reaches its synchronizer, so it stays untimed.
set unit_reset [get_ports -quiet rst_ni]
if {[llength $unit_reset] > 0} {
  set clk_period [get_property [get_clocks core_clock] period]
  unset_path_exceptions -from $unit_reset
  set_input_delay -max [expr {$clk_period * 0.30}] -clock io_clock $unit_reset
  set_input_delay -min [expr {$clk_period * 0.05}] -clock io_clock $unit_reset
}
