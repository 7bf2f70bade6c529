# ASAP7 time unit is the picosecond.
set clk_period 2600
create_clock -name clk -period $clk_period [get_ports clk]

# PORT GROUPS
set reset_inputs [get_ports -quiet {rst axi_rst}]
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
if {[llength $reset_inputs] > 0} {
  set data_inputs [delete_from_list $data_inputs $reset_inputs]
}

# DATA PORTS
set_input_delay  -clock clk -max [expr {0.40 * $clk_period}] $data_inputs
set_input_delay  -clock clk -min [expr {0.05 * $clk_period}] $data_inputs
set_output_delay -clock clk -max [expr {0.40 * $clk_period}] [all_outputs]
set_output_delay -clock clk -min [expr {0.05 * $clk_period}] [all_outputs]

# RESETS
# A reset drives every register and gets its buffer tree only at placement, so
# it is timed only in a placed block, where the layout reads this file again.
# The same budgets as the data inputs apply.
set block_placed 0
if {[llength [info commands ord::get_db_block]] > 0} {
  set block [ord::get_db_block]
  if {$block ne "NULL"} {
    set first_cell [lindex [$block getInsts] 0]
    if {$first_cell ne "" && [$first_cell isPlaced]} {
      set block_placed 1
    }
  }
}
if {$block_placed && [llength $reset_inputs] > 0} {
  set_input_delay -clock clk -max [expr {0.40 * $clk_period}] $reset_inputs
  set_input_delay -clock clk -min [expr {0.05 * $clk_period}] $reset_inputs
}
