# 96 MHz single clock; ports are registered on both sides of the boundary.
set clk_period 10.417
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 0.25 [get_clocks clk]

# PORTS
# The gated clock outputs of asg_pwr, present only when that unit is built
# alone, carry clocks and get no output delay.
set clock_outputs [get_ports -quiet gclk_*]
set data_inputs   [delete_from_list [all_inputs] [get_ports clk]]
set data_outputs  [delete_from_list [all_outputs] $clock_outputs]

set max_in  [expr {0.40 * $clk_period}]
set min_in  [expr {0.05 * $clk_period}]
set max_out [expr {0.40 * $clk_period}]
set min_out [expr {0.05 * $clk_period}]

set_input_delay  -max $max_in  -clock clk $data_inputs
set_input_delay  -min $min_in  -clock clk $data_inputs
set_output_delay -max $max_out -clock clk $data_outputs
set_output_delay -min $min_out -clock clk $data_outputs

set_driving_cell -lib_cell sg13g2_buf_4 $data_inputs
set_load 0.02 [all_outputs]
