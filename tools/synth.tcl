proc setting {name {default ""}} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

proc require {name} {
  set value [setting $name]
  if {$value eq ""} {
    error "synth.tcl: $name is not set"
  }
  return $value
}

proc read_text {path} {
  set handle [open $path r]
  set text [read $handle]
  close $handle
  return $text
}

proc cell_list {counts} {
  set text {}
  foreach cell [lsort [dict keys $counts]] {
    lappend text "$cell*[dict get $counts $cell]"
  }
  return [join $text { }]
}

# First path of a timing report: slack, ends, depth and the cells on it.
proc first_path {path} {
  set result [dict create slack - start - end - depth 0 cells {}]
  set counts [dict create]
  set seen 0
  foreach line [split [read_text $path] "\n"] {
    if {[regexp {^Endpoint (\S+), slack (-?[0-9.]+)} $line -> name slack]} {
      if {$seen} {
        break
      }
      dict set result end $name
      dict set result slack [format %.1f $slack]
      set seen 1
    } elseif {[regexp {^Startpoint ([^, ]+)} $line -> name]} {
      dict set result start $name
    } elseif {$seen && [regexp {^\s*-?[0-9.]+\s+-?[0-9.]+\s.*\((\S+?)(_ASAP7_75t_\w+)?\) \S+$} $line -> cell]} {
      if {$cell ne "port"} {
        dict incr counts $cell
        dict incr result depth
      }
    }
  }
  dict set result cells [cell_list $counts]
  return $result
}

# First path of the layout estimate, which counts the clock tree, the wires
# and the buffers that the flow will put on wide nets.
proc first_estimate_path {path} {
  set result [dict create slack - start - end - depth 0 cells {}]
  set counts [dict create]
  set seen 0
  foreach line [split [read_text $path] "\n"] {
    if {[regexp {^Path from (\S+) to (\S+): .* slack (-?[0-9.]+)$} $line -> start end slack]} {
      if {$seen} {
        break
      }
      dict set result start $start
      dict set result end $end
      dict set result slack [format %.1f $slack]
      set seen 1
    } elseif {$seen && [regexp {^\s+[0-9.]+\s+[0-9.]+\s+[0-9.]+\s+[0-9]+\s+(\S+?)(_ASAP7_75t_\w+)?\s} $line -> cell]} {
      dict incr counts $cell
      dict incr result depth
    } elseif {$seen && [string trim $line] eq ""} {
      break
    }
  }
  dict set result cells [cell_list $counts]
  return $result
}

set started [clock milliseconds]

# SETTINGS
set top       [require SYNTH_TOP]
set out_dir   [require SYNTH_OUT]
set sdc       [require SYNTH_SDC]
set sources   [require SYNTH_SOURCES]
set libraries [require SYNTH_LIBS]
set lefs      [setting SYNTH_LEFS]
set includes  [setting SYNTH_INCLUDES]
set defines   [setting SYNTH_DEFINES]
set params    [setting SYNTH_PARAMS]
set dont_use  [setting SYNTH_DONT_USE]
set resets    [setting SYNTH_RESETS]
set threads   [setting SYNTH_THREADS 1]
set effort    [setting SYNTH_EFFORT medium]
set mem_bits  [require SYNTH_MEM_MAX_BITS]

file mkdir $out_dir
set_thread_count $threads

# LIBRARIES
# The first file sets the time unit, so the standard cells come ahead of the macros.
if {$dont_use ne ""} {
  read_liberty -dont_use $dont_use $libraries
} else {
  read_liberty $libraries
}
if {$lefs ne ""} {
  read_lef $lefs
}

# DESIGN
set rtl_options [list -top $top]
foreach dir $includes {
  lappend rtl_options -include $dir
}
foreach name $defines {
  lappend rtl_options -define $name
}
set param_text {}
foreach word $params {
  regsub {^-G} $word {} assignment
  lappend rtl_options -parameter $assignment
  lappend param_text $assignment
}
read_rtl {*}$rtl_options $sources
if {$resets ne ""} {
  set_reset_inputs $resets
}
set_design_rules -same_polarity
set_memory_limit $mem_bits

# CONSTRAINTS AND BUILD
read_sdc $sdc
synthesize -effort $effort

# REPORTS
write_netlist $out_dir/netlist.v
report_results > $out_dir/results.rpt
report_design_area > $out_dir/area.rpt
report_cell_usage -flat > $out_dir/cells.rpt
report_estimate > $out_dir/estimate.rpt
report_checks -path_count 5 -digits 1 > $out_dir/timing.rpt
report_checks -format end -path_count 50 -digits 1 > $out_dir/endpoints.rpt

# Register and macro paths alone, apart from the port budgets of the constraints.
set macro_cells [get_cells -quiet -filter "is_macro==true" *]
set inner_starts [all_registers -clock_pins]
set inner_ends [all_registers -data_pins]
if {[llength $macro_cells] > 0} {
  lappend inner_starts {*}[get_pins -quiet -of_objects $macro_cells -filter "is_register_clock==true"]
  lappend inner_ends {*}[get_pins -quiet -of_objects $macro_cells -filter "direction==input"]
}
if {[llength $inner_starts] > 0 && [llength $inner_ends] > 0} {
  report_checks -from $inner_starts -to $inner_ends -path_count 5 -digits 1 > $out_dir/internal.rpt
} else {
  close [open $out_dir/internal.rpt w]
}

# SUMMARY
set figures [dict create cells 0 registers 0 area 0]
foreach line [split [read_text $out_dir/results.rpt] "\n"] {
  if {[regexp {^(cells|registers|area) ([0-9.]+)$} $line -> key value]} {
    dict set figures $key $value
  }
}

set estimate [first_estimate_path $out_dir/estimate.rpt]
set worst [first_path $out_dir/timing.rpt]
set inner [first_path $out_dir/internal.rpt]
set seconds [expr {([clock milliseconds] - $started) / 1000.0}]

set handle [open $out_dir/summary.txt w]
puts $handle "unit $top"
puts $handle "params [join $param_text { }]"
puts $handle "defines [join $defines { }]"
puts $handle "cells [dict get $figures cells]"
puts $handle "registers [dict get $figures registers]"
puts $handle "macros [llength $macro_cells]"
puts $handle "area [dict get $figures area]"
foreach {prefix path} [list "" $estimate sta_ $worst internal_ $inner] {
  puts $handle "${prefix}slack [dict get $path slack]"
  puts $handle "${prefix}startpoint [dict get $path start]"
  puts $handle "${prefix}endpoint [dict get $path end]"
  puts $handle "${prefix}depth [dict get $path depth]"
  puts $handle "${prefix}path_cells [dict get $path cells]"
}
puts $handle "seconds [format %.1f $seconds]"
close $handle
