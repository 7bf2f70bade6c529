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
set boxes     [setting SYNTH_BOXES]
set box_units [setting SYNTH_BOX_UNITS]
set stages    [setting SYNTH_STAGES]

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
foreach name $boxes {
  lappend rtl_options -blackbox $name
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
set build_options [list -effort $effort]
if {$stages ne ""} {
  lappend build_options -stages $stages
}
synthesize {*}$build_options

# REPORTS
write_netlist $out_dir/netlist.v
report_results > $out_dir/results.rpt
report_design_area > $out_dir/area.rpt
report_cell_usage -flat > $out_dir/cells.rpt
report_estimate > $out_dir/estimate.rpt
report_checks -path_count 5 -digits 1 > $out_dir/timing.rpt
report_checks -format end -path_count 50 -digits 1 > $out_dir/endpoints.rpt

# Register and macro paths alone, apart from the port budgets of the constraints.
# Black boxes count as macros here.
set macro_cells [get_cells -quiet -filter "is_macro==true" *]
set box_cells {}
foreach box $boxes {
  lappend box_cells {*}[get_cells -quiet -filter "ref_name==$box" *]
}
set box_count [llength $box_cells]
set macro_count [llength $macro_cells]
foreach cell $box_cells {
  if {[lsearch -exact $macro_cells $cell] < 0} {
    lappend macro_cells $cell
  } else {
    incr macro_count -1
  }
}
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

# NAMED PATHS
# SYNTH_PATHS names groups of endpoints as name=pattern. paths.rpt gets the
# worst path from a register or macro to each group with an ideal clock, and
# the summary its slack. A group that matches no pin stops the run.
set named_paths [dict create]
set handle [open $out_dir/paths.rpt w]
foreach item [setting SYNTH_PATHS] {
  if {![regexp {^([^=]+)=(.+)$} $item -> name pattern]} {
    error "synth.tcl: SYNTH_PATHS entry $item is not name=pattern"
  }
  set pins [get_pins -quiet -hierarchical $pattern]
  if {[llength $pins] == 0} {
    error "synth.tcl: no pin of $top matches $pattern ($name)"
  }
  report_checks -from $inner_starts -to $pins -path_count 1 -digits 1 > $out_dir/path_$name.rpt
  dict set named_paths $name [first_path $out_dir/path_$name.rpt]
  puts $handle "Group $name: $pattern, [llength $pins] pins"
  puts $handle [read_text $out_dir/path_$name.rpt]
  file delete $out_dir/path_$name.rpt
}
close $handle

# SUMMARY
# A figure or a path that a report lacks stops the run, so that a summary never
# shows a zero or a blank in its place.
set figures [dict create]
foreach line [split [read_text $out_dir/results.rpt] "\n"] {
  if {[regexp {^(cells|registers|area) ([0-9.]+)$} $line -> key value]} {
    dict set figures $key $value
  } elseif {[regexp {^peak memory ([0-9.]+) MB$} $line -> value]} {
    dict set figures memory $value
  }
}
foreach key {cells registers area memory} {
  if {![dict exists $figures $key]} {
    error "synth.tcl: results.rpt of $top has no $key"
  }
}

set estimate [first_estimate_path $out_dir/estimate.rpt]
set worst [first_path $out_dir/timing.rpt]
set inner [first_path $out_dir/internal.rpt]
foreach {name path} [list estimate.rpt $estimate timing.rpt $worst internal.rpt $inner] {
  if {![string is double -strict [dict get $path slack]] || [dict get $path start] eq "-"} {
    error "synth.tcl: $name of $top holds no path"
  }
}
set seconds [expr {([clock milliseconds] - $started) / 1000.0}]

set handle [open $out_dir/summary.txt w]
puts $handle "unit $top"
puts $handle "params [join $param_text { }]"
puts $handle "defines [join $defines { }]"
puts $handle "effort $effort"
puts $handle "cells [dict get $figures cells]"
puts $handle "registers [dict get $figures registers]"
puts $handle "macros $macro_count"
puts $handle "boxes $box_count"
puts $handle "area [dict get $figures area]"
foreach {prefix path} [list "" $estimate sta_ $worst internal_ $inner] {
  puts $handle "${prefix}slack [dict get $path slack]"
  puts $handle "${prefix}startpoint [dict get $path start]"
  puts $handle "${prefix}endpoint [dict get $path end]"
  puts $handle "${prefix}depth [dict get $path depth]"
  puts $handle "${prefix}path_cells [dict get $path cells]"
}
dict for {name path} $named_paths {
  puts $handle "path_${name}_slack [dict get $path slack]"
  puts $handle "path_${name}_startpoint [dict get $path start]"
  puts $handle "path_${name}_endpoint [dict get $path end]"
}
puts $handle "seconds [format %.1f $seconds]"
puts $handle "memory_mb [dict get $figures memory]"

# BUILD WITH ITS BLACK BOXES
# The paths inside a box were timed in the box's own run, so the build's worst
# path is the worst of this run and of those runs. The port paths of a box are
# timed here through its model, so with an ideal clock a box adds only its
# register paths. Its estimate may still come from a port path under the budget
# of the constraints, which the summary shows by its start and end.
proc candidate {path run} {
  return [list [dict get $path slack] $run [dict get $path start] [dict get $path end]]
}

set build [dict create slack [candidate $estimate $top] sta_slack [candidate $worst $top] \
  internal_slack [candidate $inner $top]]
set totals [dict create cells [dict get $figures cells] registers [dict get $figures registers] \
  area [dict get $figures area]]
foreach unit_dir $box_units {
  set unit [file tail $unit_dir]
  if {![file exists $unit_dir/summary.txt]} {
    error "synth.tcl: the black box $unit has no summary in $unit_dir"
  }
  set box_figures [dict create]
  foreach line [split [read_text $unit_dir/summary.txt] "\n"] {
    if {[regexp {^(\S+) (.*)$} $line -> key value]} {
      dict set box_figures $key $value
    }
  }
  foreach key {params effort cells registers area slack startpoint endpoint internal_slack internal_startpoint
               internal_endpoint} {
    if {![dict exists $box_figures $key]} {
      error "synth.tcl: the summary of the black box $unit has no $key"
    }
    puts $handle "box_${unit}_$key [dict get $box_figures $key]"
  }
  foreach key {cells registers area slack internal_slack} {
    if {![string is double -strict [dict get $box_figures $key]]} {
      error "synth.tcl: the $key of the black box $unit is not a number"
    }
  }

  # Each instance stands for the whole unit in the totals.
  set instances [get_cells -quiet -filter "ref_name==$unit" *]
  if {[llength $instances] == 0} {
    error "synth.tcl: no instance of the black box $unit is left in $top"
  }
  set cell_area 0.0
  foreach cell $instances {
    set cell_area [expr {$cell_area + [get_property $cell area]}]
  }
  set count [llength $instances]
  puts $handle "box_${unit}_instances $count"
  dict set totals cells [expr {[dict get $totals cells] - $count + $count * [dict get $box_figures cells]}]
  dict set totals registers [expr {[dict get $totals registers] + $count * [dict get $box_figures registers]}]
  dict set totals area [expr {[dict get $totals area] - $cell_area + $count * [dict get $box_figures area]}]

  set box_paths [dict create \
    slack [list [dict get $box_figures slack] $unit [dict get $box_figures startpoint] \
      [dict get $box_figures endpoint]] \
    internal [list [dict get $box_figures internal_slack] $unit [dict get $box_figures internal_startpoint] \
      [dict get $box_figures internal_endpoint]]]
  foreach {key source} {slack slack sta_slack internal internal_slack internal} {
    set value [dict get $box_paths $source]
    if {[lindex $value 0] < [lindex [dict get $build $key] 0]} {
      dict set build $key $value
    }
  }
}
if {$box_units ne ""} {
  puts $handle "build_cells [dict get $totals cells]"
  puts $handle "build_registers [dict get $totals registers]"
  puts $handle "build_area [format %.3f [dict get $totals area]]"
  foreach key {slack sta_slack internal_slack} {
    lassign [dict get $build $key] value run start end
    regsub {slack$} $key {} prefix
    puts $handle "build_$key $value"
    puts $handle "build_${prefix}run $run"
    puts $handle "build_${prefix}startpoint $start"
    puts $handle "build_${prefix}endpoint $end"
  }
}
close $handle
