set unit $::env(WZ_UNIT)
set out $::env(WZ_OUT)

foreach lib [glob $::env(WZ_LIB_DIR)/*.lib] {
  read_liberty $lib
}
foreach lib [glob -nocomplain $out/*_models.lib] {
  read_liberty $lib
}
read_verilog $out/netlist.v
link_design $unit
read_sdc $out/constraints.sdc

# Recovery and removal checks are left to layout. Before placement the
# synchronized reset is one unbuffered net to every flop, so its slack says
# nothing about the design.
sta::set_recovery_removal_checks_enabled 0

set report [open $out/timing.txt w]
puts $report "unit $unit"
puts $report "clock_period [get_property [get_clocks core_clock] period]"

# SETUP SUMMARY
set worst [worst_slack -max]
puts $report "worst_setup_slack [format %.1f $worst]"
puts $report "total_negative_slack [format %.1f [total_negative_slack -max]]"
set paths [find_timing_paths -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -sort_by_slack]
puts $report "paths [llength $paths]"
set rank 0
foreach path $paths {
  incr rank
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  set slack [get_property $path slack]
  puts $report "path $rank slack [format %.1f $slack] start $start end $end"
}

# PORT TO PORT PATHS
# Reset is left out on purpose: its assertion clears flops asynchronously,
# and those clear arcs would otherwise show as paths to every output.
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_n*]]
set through [find_timing_paths -from $data_inputs -to [all_outputs] -unconstrained \
  -group_path_count 10 -endpoint_path_count 1]
puts $report "port_to_port_paths [llength $through]"
foreach path $through {
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  puts $report "port_to_port start $start end $end"
}
puts $report "end"
close $report

# PORT SLACK PER BUS
# The boxed engine is timed at the top from these figures.
set buses [dict create]
foreach port [get_ports *] {
  regsub {\[[0-9]+\]$} [get_full_name $port] {} bus
  dict lappend buses $bus $port
}
set port_file [open $out/port_slack.txt w]
dict for {bus ports} $buses {
  set direction [get_property [lindex $ports 0] direction]
  if {$direction eq "input"} {
    set found [find_timing_paths -from $ports -group_path_count 1 -endpoint_path_count 1]
  } else {
    set found [find_timing_paths -to $ports -group_path_count 1 -endpoint_path_count 1]
  }
  if {[llength $found] == 0} {
    puts $port_file "$bus $direction none"
  } else {
    puts $port_file "$bus $direction [format %.1f [get_property [lindex $found 0] slack]]"
  }
}
close $port_file

report_checks -path_delay max -group_path_count 3 -fields {fanout cap slew} -digits 1 \
  > $out/worst_paths.txt
report_checks -from $data_inputs -to [all_outputs] -unconstrained -digits 1 \
  > $out/port_to_port.txt
exit
