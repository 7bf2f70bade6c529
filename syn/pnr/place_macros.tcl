# MACROS IN TILE ORDER
# The RAM wrappers name a tile g_row[R].g_col[C]. Tiles are taken column by
# column, so the tiles that share data bits sit on one channel.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set dbu [$tech getDbUnitsPerMicron]

proc tile_key {name} {
  if {[regexp {^(.*)g_row\\?\[(\d+)\\?\]\.g_col\\?\[(\d+)\\?\](.*)$} $name -> head row col tail]} {
    return [format {%s|%06d|%06d|%s} $head $col $row $tail]
  }
  return $name
}

set macros {}
foreach inst [$block getInsts] {
  if {[$inst isBlock]} {
    lappend macros [list [tile_key [$inst getName]] $inst]
  }
}
set macros [lsort -dictionary -index 0 $macros]
set count [llength $macros]
if {$count == 0} {
  return
}

# SLOT SIZE
# The slot takes the largest outline. Every pin must sit on the left edge in
# R0, because the columns are mirrored so that their pins face a channel.
set slot_width 0
set slot_height 0
foreach entry $macros {
  set master [[lindex $entry 1] getMaster]
  set slot_width [expr {max($slot_width, [$master getWidth])}]
  set slot_height [expr {max($slot_height, [$master getHeight])}]
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] in {POWER GROUND}} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        if {[$box xMin] != 0} {
          utl::error FLW 901 "[$master getName] has pin [$mterm getName] off its left edge."
        }
      }
    }
  }
}

# TRACK GRID
# A pin centre must fall on a track of the horizontal pin layer. It is kept
# off the tracks of the layer above by 16 nm or more, so that the router
# reaches it by a wire from the channel and not by a via dropped onto the pin.
proc track_grid {block tech layer_name direction} {
  set grid [$block findTrackGrid [$tech findLayer $layer_name]]
  if {$direction eq "y"} {
    set lines [$grid getGridY]
  } else {
    set lines [$grid getGridX]
  }
  return [list [lindex $lines 0] [expr {[lindex $lines 1] - [lindex $lines 0]}]]
}

lassign [track_grid $block $tech M4 y] y_track_origin y_pitch
lassign [track_grid $block $tech M5 x] x_track_origin x_pitch
set x_track_origin [expr {$x_track_origin + $x_pitch / 2}]

set first_master [[lindex $macros 0 1] getMaster]
foreach mterm [$first_master getMTerms] {
  if {[$mterm getSigType] ni {POWER GROUND}} {
    set box [lindex [[lindex [$mterm getMPins] 0] getGeometry] 0]
    set pin_centre_y [expr {([$box yMin] + [$box yMax]) / 2}]
    set pin_centre_x [expr {([$box xMin] + [$box xMax]) / 2}]
    break
  }
}
if {($slot_height % $y_pitch) != 0} {
  utl::error FLW 903 "Macro height [expr {$slot_height / double($dbu)}] um is off the track pitch."
}

# ARRAY SIZE
# A group is a column in MY, a channel and a column in R0, and neighbouring
# groups abut back to back. The row count is chosen to make the narrower of
# the channels and the bands of rows above and below the array as wide as it
# can be. Half a channel is left at each side of the core.
#
# The macros of a group abut back to back, because the checker counts any
# narrower gap between their obstructions as a fault. Stacked macros keep a
# gap of 20 tracks, so that the wire on the lowest pin of one keeps its
# spacing to the obstruction of the one below.
set core [$block getCoreArea]
set core_width [$core dx]
set core_height [$core dy]
set band_min [expr {int(5.0 * $dbu)}]
set row_gap [expr {20 * $y_pitch}]
set row_pitch [expr {$slot_height + $row_gap}]

set rows 0
set best_score -1
for {set try 1} {$try * $row_pitch - $row_gap + 2 * $band_min <= $core_height} {incr try} {
  set try_groups [expr {($count + 2 * $try - 1) / (2 * $try)}]
  set try_channel [expr {($core_width - 2 * $try_groups * $slot_width) / ($try_groups + 1)}]
  set band [expr {($core_height - $try * $row_pitch + $row_gap) / 2}]
  set score [expr {min($try_channel, $band)}]
  if {$score > $best_score} {
    set rows $try
    set groups $try_groups
    set channel $try_channel
    set best_score $score
  }
}
if {$rows == 0 || $channel < 4 * $dbu} {
  utl::error FLW 902 "The core cannot hold $count macros in columns with channels of 4 um."
}

set group_width [expr {2 * $slot_width + $channel}]
set array_height [expr {$rows * $row_pitch - $row_gap}]
set base_y [expr {[$core yMin] + ($core_height - $array_height) / 2}]
set base_y [expr {$base_y - (($base_y + $pin_centre_y - $y_track_origin) % $y_pitch)}]

utl::info FLW 904 "[format {Macro array of %d groups by %d rows, channels %.2f um.} \
  $groups $rows [expr {$channel / double($dbu)}]]"

# PLACEMENT
# The column in R0 is put on the track grid, and the column in MY of the next
# group abuts it, so a channel may differ from the others by under a pitch.
set index 0
set previous_right_x ""
for {set group 0} {$group < $groups} {incr group} {
  set right_x [expr {[$core xMin] + $channel / 2 + $group * $group_width + $slot_width + $channel}]
  set right_x [expr {$right_x - (($right_x + $pin_centre_x - $x_track_origin) % $x_pitch)}]
  if {$previous_right_x eq ""} {
    set left_x [expr {$right_x - $channel - $slot_width}]
    set left_x [expr {$left_x - (($left_x + $slot_width - $pin_centre_x - $x_track_origin) % $x_pitch)}]
  } else {
    set left_x [expr {$previous_right_x + $slot_width}]
  }
  set previous_right_x $right_x

  foreach side {MY R0} {
    for {set row 0} {$row < $rows && $index < $count} {incr row} {
      set inst [lindex $macros $index 1]
      set width [[$inst getMaster] getWidth]
      set y [expr {$base_y + $row * $row_pitch}]
      if {$side eq "MY"} {
        set x [expr {$left_x + $slot_width - $width}]
      } else {
        set x $right_x
      }
      place_macro -macro_name [$inst getName] \
        -location [list [expr {$x / double($dbu)}] [expr {$y / double($dbu)}]] \
        -orientation $side -exact
      $inst setPlacementStatus LOCKED
      incr index
    }
  }
}

source [file join [file dirname [info script]] macro_obstruction.tcl]
