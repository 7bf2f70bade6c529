proc require {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "box_model.tcl: $name is not set"
    exit 2
  }
  return $::env($name)
}

proc stamp {text} {
  puts "$text, [clock format [clock seconds] -gmt 1 -format %H:%M:%S]"
  flush stdout
}

proc fixed {value} {
  return [format %.3f $value]
}

# Worst slack of a port, or "" if no timed path reaches it. A port that
# nothing reads shows a slack of zero, so it is passed over first.
proc port_slack {port} {
  set pins [get_pins -quiet -of_objects [get_nets -quiet [get_full_name $port]]]
  if {[llength $pins] == 0} {
    return ""
  }
  set slack [get_property $port slack_max]
  if {$slack eq "INF" || $slack eq "" || ![string is double -strict $slack] || $slack > 1e20} {
    return ""
  }
  return $slack
}

set top     [require MODEL_TOP]
set netlist [require MODEL_NETLIST]
set libs    [require MODEL_LIBS]
set sdc     [require MODEL_SDC]
set out     [require MODEL_OUT]

# Loads of the two points of each output table, in fF.
set loads {0.72 46.08}

# LIBRARIES AND NETLIST
foreach lib $libs {
  read_liberty $lib
}
read_verilog $netlist
link_design $top
stamp "linked $top, [llength [get_cells *]] cells"

# The clock comes from the constraints, and the port delays are set anew.
read_sdc $sdc
set clock_object [lindex [all_clocks] 0]
set clock [get_full_name $clock_object]
set period [get_property $clock_object period]
set clock_port [get_full_name [lindex [get_property $clock_object sources] 0]]
set inputs [delete_from_list [all_inputs] [get_ports $clock_port]]
set outputs [all_outputs]
set_input_delay 0 -clock $clock $inputs
set_output_delay 0 -clock $clock $outputs

# INPUTS TO REGISTERS
# With the inputs at the clock edge, the setup time of an input is the period
# less its slack.
set_false_path -to $outputs
set setup [dict create]
foreach port $inputs {
  set slack [port_slack $port]
  if {$slack ne ""} {
    dict set setup [get_full_name $port] [expr {$period - $slack}]
  }
}
unset_path_exceptions -to $outputs
stamp "setup of [dict size $setup] inputs"

# REGISTERS TO OUTPUTS
# The clock-to-output delay is the period less the slack, at each load.
set_false_path -from $inputs
set launch [dict create]
foreach load $loads {
  set_load $load $outputs
  foreach port $outputs {
    set slack [port_slack $port]
    if {$slack ne ""} {
      dict lappend launch [get_full_name $port] [expr {$period - $slack}]
    }
  }
}
unset_path_exceptions -from $inputs
stamp "clock to output of [dict size $launch] outputs"

# INPUTS TO OUTPUTS
# With the paths from and to registers cut, an output's slack gives its worst
# path from any input, and an input's slack its worst path to any output. An
# arc takes the smaller of the two, which is never below the true delay.
set_false_path -from [all_registers]
set_false_path -to [all_registers -data_pins]
set through [dict create]
set fan_in [dict create]
foreach load $loads {
  set_load $load $outputs
  set from_input [dict create]
  foreach port $inputs {
    set slack [port_slack $port]
    if {$slack ne ""} {
      dict set from_input [get_full_name $port] [expr {$period - $slack}]
    }
  }
  foreach port $outputs {
    set slack [port_slack $port]
    if {$slack eq ""} {
      continue
    }
    set name [get_full_name $port]
    set to_output [expr {$period - $slack}]
    if {![dict exists $fan_in $name]} {
      set sources {}
      foreach pin [get_fanin -to $port -startpoints_only -flat] {
        set source [get_full_name $pin]
        if {[dict exists $from_input $source]} {
          lappend sources $source
        }
      }
      dict set fan_in $name $sources
    }
    foreach source [dict get $fan_in $name] {
      set delay [expr {min($to_output, [dict get $from_input $source])}]
      dict set through $name $source [concat [expr {[dict exists $through $name $source] ?
        [dict get $through $name $source] : {}}] $delay]
    }
  }
}
stamp "paths from inputs to [dict size $through] outputs"

# INPUT LOADS AND AREA
proc lib_figure {kind name} {
  global lib_figures
  if {![dict exists $lib_figures $kind $name]} {
    if {$kind eq "area"} {
      set object [get_lib_cells -quiet */$name]
    } else {
      set object [get_lib_pins -quiet */$name]
    }
    set value 0.0
    if {[llength $object]} {
      set value [get_property [lindex $object 0] $kind]
    }
    dict set lib_figures $kind $name $value
  }
  return [dict get $lib_figures $kind $name]
}

set lib_figures [dict create]
set capacitance [dict create]
foreach port [all_inputs] {
  set total 0.0
  foreach pin [get_pins -quiet -of_objects [get_nets -quiet [get_full_name $port]]] {
    if {[get_property $pin direction] eq "input"} {
      set ref [get_property [get_cells -of_objects $pin] ref_name]
      set total [expr {$total + [lib_figure capacitance $ref/[get_property $pin lib_pin_name]]}]
    }
  }
  dict set capacitance [get_full_name $port] $total
}

set area 0.0
foreach cell [get_cells *] {
  set area [expr {$area + [lib_figure area [get_property $cell ref_name]]}]
}
stamp "input loads and area"

# LIBERTY
proc write_delay_table {handle kind values} {
  global loads
  puts $handle "        $kind\(load_table\) \{"
  puts $handle "          index_1(\"[join $loads {, }]\");"
  puts $handle "          values(\"[join [lmap value $values {fixed $value}] {, }]\");"
  puts $handle "        \}"
}

proc write_pin {handle name direction} {
  global setup launch through capacitance clock_port loads
  puts $handle "    pin(\"$name\") \{"
  puts $handle "      direction : $direction;"
  if {$direction eq "input"} {
    puts $handle "      capacitance : [fixed [dict get $capacitance $name]];"
    if {[dict exists $setup $name]} {
      set value [fixed [dict get $setup $name]]
      puts $handle "      timing() \{"
      puts $handle "        related_pin : \"$clock_port\";"
      puts $handle "        timing_type : setup_rising;"
      puts $handle "        rise_constraint(scalar) \{ values(\"$value\"); \}"
      puts $handle "        fall_constraint(scalar) \{ values(\"$value\"); \}"
      puts $handle "      \}"
    }
  } else {
    if {[dict exists $launch $name]} {
      puts $handle "      timing() \{"
      puts $handle "        related_pin : \"$clock_port\";"
      puts $handle "        timing_type : rising_edge;"
      write_delay_table $handle cell_rise [dict get $launch $name]
      write_delay_table $handle cell_fall [dict get $launch $name]
      puts $handle "      \}"
    }
    if {[dict exists $through $name]} {
      dict for {source delays} [dict get $through $name] {
        if {[llength $delays] != [llength $loads]} {
          continue
        }
        puts $handle "      timing() \{"
        puts $handle "        related_pin : \"$source\";"
        puts $handle "        timing_type : combinational;"
        write_delay_table $handle cell_rise $delays
        write_delay_table $handle cell_fall $delays
        puts $handle "      \}"
      }
    }
  }
  puts $handle "    \}"
}

set handle [open $out.tmp w]
puts $handle "library (${top}_model) \{"
puts $handle "  delay_model : table_lookup;"
puts $handle "  time_unit : \"1ps\";"
puts $handle "  capacitive_load_unit (1,fF);"
puts $handle "  voltage_unit : \"1V\";"
puts $handle "  current_unit : \"1mA\";"
puts $handle "  pulling_resistance_unit : \"1kohm\";"
puts $handle "  leakage_power_unit : \"1pW\";"
foreach {key value} {input_threshold_pct_rise 50 input_threshold_pct_fall 50 output_threshold_pct_rise 50
                     output_threshold_pct_fall 50 slew_lower_threshold_pct_rise 10 slew_lower_threshold_pct_fall 10
                     slew_upper_threshold_pct_rise 90 slew_upper_threshold_pct_fall 90} {
  puts $handle "  $key : $value;"
}
puts $handle "  lu_table_template(load_table) \{"
puts $handle "    variable_1 : total_output_net_capacitance;"
puts $handle "    index_1(\"[join $loads {, }]\");"
puts $handle "  \}"

# Buses by their declared range, read from the bit names of the ports.
set buses [dict create]
set singles {}
foreach port [concat [all_inputs] $outputs] {
  set name [get_full_name $port]
  if {[regexp {^(.+)\[([0-9]+)\]$} $name -> bus bit]} {
    dict lappend buses $bus $bit
  } else {
    lappend singles $name
  }
}
dict for {bus bits} $buses {
  set high [tcl::mathfunc::max {*}$bits]
  set low [tcl::mathfunc::min {*}$bits]
  puts $handle "  type (${bus}_type) \{"
  puts $handle "    base_type : array;"
  puts $handle "    data_type : bit;"
  puts $handle "    bit_width : [expr {$high - $low + 1}];"
  puts $handle "    bit_from : $high;"
  puts $handle "    bit_to : $low;"
  puts $handle "  \}"
}

puts $handle "  cell ($top) \{"
puts $handle "    area : [fixed $area];"
puts $handle "    is_macro_cell : true;"
puts $handle "    dont_touch : true;"
puts $handle "    dont_use : true;"
foreach name $singles {
  set direction [get_property [get_ports $name] direction]
  if {$name eq $clock_port} {
    puts $handle "    pin(\"$name\") \{"
    puts $handle "      direction : input;"
    puts $handle "      clock : true;"
    puts $handle "      capacitance : [fixed [dict get $capacitance $name]];"
    puts $handle "    \}"
  } else {
    write_pin $handle $name $direction
  }
}
dict for {bus bits} $buses {
  set direction [get_property [get_ports "$bus\[[lindex $bits 0]\]"] direction]
  puts $handle "    bus(\"$bus\") \{"
  puts $handle "      bus_type : ${bus}_type;"
  puts $handle "      direction : $direction;"
  foreach bit [lsort -integer -decreasing $bits] {
    write_pin $handle "$bus\[$bit\]" $direction
  }
  puts $handle "    \}"
}
puts $handle "  \}"
puts $handle "\}"
close $handle

# A model without arcs would leave every pin of the box to a guess in the top
# run.
if {[dict size $setup] == 0 || [dict size $launch] == 0} {
  puts stderr "box_model.tcl: the model of $top has no setup times or no clock-to-output delays"
  exit 1
}
file rename -force $out.tmp $out
stamp "model of $top: [dict size $setup] setup times, [dict size $launch] clock-to-output delays,\
  [dict size $through] outputs behind inputs, area [fixed $area]"
exit 0
