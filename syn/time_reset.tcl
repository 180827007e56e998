# Times a unit's reset release from the floorplan on. The top's own reset is
# asynchronous and only reaches its synchronizer, so it stays untimed.
source [file join [file dirname [info script]] port_delays.tcl]

set port_reference [lindex [all_registers -clock_pins] 0]
set unit_reset [get_ports -quiet rst_ni]
if {[llength $unit_reset] > 0} {
  unset_path_exceptions -from $unit_reset
  wz_input_delays $unit_reset $port_reference
}

wz_port_budgets $port_reference $port_reference
