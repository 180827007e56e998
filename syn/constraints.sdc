# One clock, 384 MHz, with minimum and maximum delays on every port
set clk_period 2604
set top_level [expr {[llength [get_ports -quiet clk_i]] == 0}]
if {$top_level} {
  set clk_port [get_ports clk]
  set rst_port [get_ports rst_n]
} else {
  set clk_port [get_ports clk_i]
  set rst_port [get_ports rst_ni]
}
create_clock -name core_clock -period $clk_period $clk_port
set_clock_uncertainty -setup 50 [get_clocks core_clock]
set_clock_uncertainty -hold 10 [get_clocks core_clock]

# The ports face flops of neighbouring units on the same clock tree. Their
# delays are taken from the clock pin of one of the unit's own flops, which
# stands for the neighbour's flop: the port clock then carries the insertion
# delay of the unit's own tree at each corner, none while the clock is ideal
# and the propagated one after clock-tree synthesis. A fixed latency would
# fit one tree only, and on a unit with a shorter tree every output would
# look early at hold. Once the tree is built, syn/port_clock.tcl moves the
# inputs to the earliest sink and the outputs to the latest.
set port_reference [lindex [all_registers -clock_pins] 0]
if {$port_reference ne ""} {
  set port_clock [list -clock [get_clocks core_clock] -reference_pin $port_reference]
} else {
  # A unit without flops has port-to-port paths only
  create_clock -name io_clock -period $clk_period
  set_clock_uncertainty -setup 50 [get_clocks io_clock]
  set_clock_uncertainty -hold 10 [get_clocks io_clock]
  set port_clock [list -clock [get_clocks io_clock]]
}

# Hold at a cut between two units belongs to the receiving side: an input
# may change at the clock edge (minimum delay 0), so each unit pads its own
# input paths, and an output's 5 % minimum only keeps the driving side from
# padding the same path a second time. The top must then keep the skew
# between a driving flop and the receiving unit's earliest sink below the
# driver's clock-to-output delay, as Sign-off states.
set data_inputs [delete_from_list [all_inputs -no_clocks] $rst_port]
set_input_delay -max [expr {$clk_period * 0.30}] {*}$port_clock $data_inputs
set_input_delay -min 0 {*}$port_clock $data_inputs
set_output_delay -max [expr {$clk_period * 0.30}] {*}$port_clock [all_outputs]
set_output_delay -min [expr {$clk_period * 0.05}] {*}$port_clock [all_outputs]

# Each input is driven by a 2x buffer and each output drives the platform's
# synthesis load, about four gate inputs.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.898 [all_outputs]

# The reset is left untimed until placement has buffered it, so synthesis and
# the floorplan repair see data paths only. syn/time_reset.tcl then times a
# unit's reset release, which comes from the synchronizer register at the top.
set_false_path -from $rst_port
