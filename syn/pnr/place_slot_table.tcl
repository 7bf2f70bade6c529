# SLOT TABLE COLUMN
# The register files of the sequencer's slot table are stacked in one column
# at the middle of the core, all unmirrored, so that every pin edge faces the
# rows on its left. The router left faults at every mirrored copy of this view
# and none at an unmirrored one.

set block [ord::get_db_block]
set tech [ord::get_db_tech]
set dbu [$tech getDbUnitsPerMicron]

set macros {}
foreach inst [$block getInsts] {
  if {[$inst isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -dictionary -index 0 $macros]
if {[llength $macros] == 0} {
  return
}

# PIN POSITION
# Every signal pin must lie on the left edge of the view, and the first one
# sets the alignment of the whole column.
set width 0
set height 0
set pin_x ""
set pin_y ""
foreach entry $macros {
  set master [[lindex $entry 1] getMaster]
  set width [expr {max($width, [$master getWidth])}]
  set height [expr {max($height, [$master getHeight])}]
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] in {POWER GROUND}} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        if {[$box xMin] != 0} {
          utl::error FLW 911 "[$master getName] has pin [$mterm getName] off its left edge."
        }
        if {$pin_y eq ""} {
          set pin_x [expr {([$box xMin] + [$box xMax]) / 2}]
          set pin_y [expr {([$box yMin] + [$box yMax]) / 2}]
        }
      }
    }
  }
}

# TRACKS
# Pin centres sit on tracks of M4 and half a pitch off the tracks of M5, so the
# router reaches each pin by a wire on M4 and not by a via onto it.
proc first_track {block tech layer_name axis} {
  set grid [$block findTrackGrid [$tech findLayer $layer_name]]
  if {$axis eq "y"} {
    set lines [$grid getGridY]
  } else {
    set lines [$grid getGridX]
  }
  return [list [lindex $lines 0] [expr {[lindex $lines 1] - [lindex $lines 0]}]]
}
lassign [first_track $block $tech M4 y] y_origin y_pitch
lassign [first_track $block $tech M5 x] x_origin x_pitch
set x_origin [expr {$x_origin + $x_pitch / 2}]

if {$height % $y_pitch != 0} {
  utl::error FLW 912 "Macro height [expr {$height / double($dbu)}] um is off the M4 pitch."
}

# COLUMN
# A gap of about 10 um between the macros keeps the wires of the lowest pins
# of one clear of the macro below.
set gap [expr {((10 * $dbu + $y_pitch - 1) / $y_pitch) * $y_pitch}]
set count [llength $macros]
set column_height [expr {$count * $height + ($count - 1) * $gap}]
set core [$block getCoreArea]
if {$column_height > [$core dy] - 20 * $dbu} {
  utl::error FLW 913 "The core cannot hold $count macros in one column."
}

set x [expr {[$core xMin] + ([$core dx] - $width) / 2}]
set x [expr {$x - (($x + $pin_x - $x_origin) % $x_pitch)}]
set y [expr {[$core yMin] + ([$core dy] - $column_height) / 2}]
set y [expr {$y - (($y + $pin_y - $y_origin) % $y_pitch)}]

foreach entry $macros {
  set inst [lindex $entry 1]
  place_macro -macro_name [$inst getName] \
    -location [list [expr {$x / double($dbu)}] [expr {$y / double($dbu)}]] \
    -orientation R0 -exact
  $inst setPlacementStatus LOCKED
  set y [expr {$y + $height + $gap}]
}
utl::info FLW 914 "[format {%d macros in one column at x %.3f um.} $count [expr {$x / double($dbu)}]]"
