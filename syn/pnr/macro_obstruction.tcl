# PIN LAYER OBSTRUCTION
# The register file views obstruct the pin layer only from 100 nm inside the
# pin edge, while their supply pins start 24 nm past the signal pins. The
# router filled that strip with wire ends and vias and left spacing and
# end-of-line faults against the supply pins at every macro. The obstruction
# of each such view is widened here to the whole outline, as the single-port
# views already have it, so the pins are reached from outside the macro only.
set widened {}
foreach inst [[ord::get_db_block] getInsts] {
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
    utl::info FLW 905 "Obstruction of [$master getName] on [$pin_layer getName] widened to the outline."
  }
}
