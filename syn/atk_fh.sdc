# ASAP7 time unit is the picosecond.
set clk_period 2600
create_clock -name clk -period $clk_period [get_ports clk]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay  -clock clk -max [expr {0.40 * $clk_period}] $data_inputs
set_input_delay  -clock clk -min [expr {0.05 * $clk_period}] $data_inputs
set_output_delay -clock clk -max [expr {0.40 * $clk_period}] [all_outputs]
set_output_delay -clock clk -min [expr {0.05 * $clk_period}] [all_outputs]
