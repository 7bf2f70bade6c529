# PIN LAYER OBSTRUCTION
# The register file views leave the first 100 nm of their pin layer open,
# while their supply pins start 24 nm past the signal pins. The router puts
# wire ends and vias into that strip, against the supply pins, so the
# obstruction of each such view is widened to its whole outline here and the
# pins are reached from outside the macro alone.
set block [ord::get_db_block]
set widened {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$inst isBlock] || [$master getName] in $widened} {
    continue
  }
  lappend widened [$master getName]

  set pin_layer ""
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ni {POWER GROUND}} {
      set pin_layer [[lindex [[lindex [$mterm getMPins] 0] getGeometry] 0] getTechLayer]
      break
    }
  }
  if {$pin_layer eq ""} {
    continue
  }

  set covered 0
  foreach box [$master getObstructions] {
    if {[$box getTechLayer] eq $pin_layer && [$box xMin] <= 0 && [$box xMax] >= [$master getWidth]} {
      set covered 1
    }
  }
  if {!$covered} {
    odb::dbBox_create $master $pin_layer 0 0 [$master getWidth] [$master getHeight]
    utl::info FLW 911 "Obstruction of [$master getName] on [$pin_layer getName] widened to the outline."
  }
}
