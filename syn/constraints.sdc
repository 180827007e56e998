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

# The ports face flops of neighbouring units on the same clock tree, so their
# delays are given against a virtual clock that carries the expected insertion
# delay. Without it every input that reaches a flop directly, the unit's reset
# included, looks early once the clock is propagated, and hold repair buffers
# thousands of endpoints. The latency is a source latency because the flow
# propagates every clock after clock-tree synthesis, which drops an ideal one.
# 350 ps is the slow-corner insertion delay measured on the wider units.
set io_latency 350
if {[info exists ::env(WZ_IO_LATENCY)]} {
  set io_latency $::env(WZ_IO_LATENCY)
}
create_clock -name io_clock -period $clk_period
set_clock_latency -source $io_latency [get_clocks io_clock]
# Stands for the tree until clock-tree synthesis propagates the real one
set_clock_latency $io_latency [get_clocks core_clock]
set_clock_uncertainty -setup 50 [get_clocks io_clock]
set_clock_uncertainty -hold 10 [get_clocks io_clock]

set data_inputs [delete_from_list [all_inputs -no_clocks] $rst_port]
set_input_delay -max [expr {$clk_period * 0.30}] -clock io_clock $data_inputs
set_input_delay -min [expr {$clk_period * 0.05}] -clock io_clock $data_inputs
set_output_delay -max [expr {$clk_period * 0.30}] -clock io_clock [all_outputs]
set_output_delay -min [expr {$clk_period * 0.05}] -clock io_clock [all_outputs]

# The reset is left untimed until placement has buffered it, so synthesis and
# the floorplan repair see data paths only. syn/time_reset.tcl then times a
# unit's reset release, which comes from the synchronizer register at the top.
set_false_path -from $rst_port
