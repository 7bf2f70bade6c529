proc require {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "timing_model.tcl: $name is not set"
    exit 2
  }
  return $::env($name)
}

set top     [require MODEL_TOP]
set netlist [require MODEL_NETLIST]
set sdc     [require MODEL_SDC]
set libs    [require MODEL_LIBS]
set out     [require MODEL_OUT]

# LIBRARIES AND NETLIST
foreach lib $libs {
  read_liberty $lib
}
read_verilog $netlist
link_design $top
read_sdc $sdc
puts "linked $top, [llength [get_cells *]] cells, [clock format [clock seconds] -gmt 1]"

# MODEL
# Port delays of the constraints do not enter the model, only the clock does,
# so the tables hold the unit's own delays from its pins to its registers and
# from its registers to its pins.
write_timing_model -library_name ${top}_model -cell_name $top $out.tmp

# A model without arcs would leave every pin of the box to a guess in the top
# run.
set handle [open $out.tmp r]
set text [read $handle]
close $handle
set arcs [regexp -all {timing_type : (setup_rising|rising_edge|combinational)} $text]
if {$arcs == 0} {
  puts stderr "timing_model.tcl: the model of $top holds no timing arcs"
  exit 1
}
file rename -force $out.tmp $out
puts "model of $top: $arcs setup checks and arcs, [clock format [clock seconds] -gmt 1]"
exit 0
