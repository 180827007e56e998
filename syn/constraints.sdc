# One clock, 384 MHz, with minimum and maximum delays on every port
set clk_period 2604
set clk_name clk_i
set rst_name rst_ni
if {[llength [get_ports -quiet clk_i]] == 0} {
  set clk_name clk
  set rst_name rst_n
}
set clk_port [get_ports $clk_name]
create_clock -name core_clock -period $clk_period $clk_port
set_clock_uncertainty -setup 50 [get_clocks core_clock]
set_clock_uncertainty -hold 10 [get_clocks core_clock]

set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports $rst_name]]
set_input_delay -max [expr {$clk_period * 0.30}] -clock core_clock $data_inputs
set_input_delay -min [expr {$clk_period * 0.05}] -clock core_clock $data_inputs
set_output_delay -max [expr {$clk_period * 0.30}] -clock core_clock [all_outputs]
set_output_delay -min [expr {$clk_period * 0.05}] -clock core_clock [all_outputs]

# The reset input is released through the synchronizer at the top, so its
# assertion is asynchronous and its release is timed from that register.
set_false_path -from [get_ports $rst_name]
