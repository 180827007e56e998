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

set data_inputs [delete_from_list [all_inputs -no_clocks] $rst_port]
set_input_delay -max [expr {$clk_period * 0.30}] -clock core_clock $data_inputs
set_input_delay -min [expr {$clk_period * 0.05}] -clock core_clock $data_inputs
set_output_delay -max [expr {$clk_period * 0.30}] -clock core_clock [all_outputs]
set_output_delay -min [expr {$clk_period * 0.05}] -clock core_clock [all_outputs]

# The reset is left untimed until placement has buffered it, so synthesis and
# the floorplan repair see data paths only. syn/time_reset.tcl then times a
# unit's reset release, which comes from the synchronizer register at the top.
set_false_path -from $rst_port
