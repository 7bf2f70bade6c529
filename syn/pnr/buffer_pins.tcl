# CLOCK PIN
# The clock comes in from above at the centre of the die, on the top routing
# layer, so that its tree reaches the corners over half the die instead of
# across it from one edge.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set clock_layer [lindex $::env(IO_PLACER_V) end]

set grid_x [[$block findTrackGrid [$tech findLayer $clock_layer]] getGridX]
set track_pitch [expr {[lindex $grid_x 1] - [lindex $grid_x 0]}]
set centre_x [expr {([$die xMin] + [$die xMax]) / 2}]
set centre_x [expr {$centre_x - (($centre_x - [lindex $grid_x 0]) % $track_pitch)}]
set centre_y [expr {([$die yMin] + [$die yMax]) / 2}]

place_pin -pin_name clk -layer $clock_layer \
  -location [list [expr {double($centre_x) / $dbu}] [expr {double($centre_y) / $dbu}]]

# RESET BESIDE THE OUTPUT VALIDS
# The output valids are gated with the reset itself, a path from input to
# output, so the reset pin stands in one group with them.
set valid_pins {}
foreach bterm [$block getBTerms] {
  if {[string match {m_axis_tvalid\[*\]} [$bterm getName]]} {
    lappend valid_pins [$bterm getName]
  }
}
set_io_pin_constraint -group -pin_names [concat rst [lsort -dictionary $valid_pins]]
