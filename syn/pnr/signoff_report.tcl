set block [ord::get_db_block]
set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# SLACK AT EACH CORNER
foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    set worst [worst_slack $side -corner $corner]
    set total [total_negative_slack $side -corner $corner]
    puts $report [format "slack %s %s worst %.2f total %.2f" $corner $check $worst $total]
  }
}

# NETS WITHOUT WIRES
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"

# AREA AND UTILIZATION
# Fillers are left out, as in the flow's own area report.
set dbu [$block getDbUnitsPerMicron]
set cell_area 0.0
set cell_count 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller]} {
    continue
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  incr cell_count
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
puts $report "cells $cell_count"
puts $report [format "area %.1f" $cell_area]
puts $report [format "core %.1f" $core_area]
puts $report [format "utilization %.1f" [expr {100.0 * $cell_area / $core_area}]]
close $report
