# MACRO FENCE
# Left to itself the macro placer set bank tiles and register files within
# 2 um of the die edge, in front of the pins there (one register file had 452
# pins behind it and 362 tracks to reach them). The macros are fenced inside
# the core with a band of 25 um on every side, which keeps rows and tracks
# between each edge and its pins' loads.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set band 25.0

set ::env(RTLMP_FENCE_LX) [expr {double([$core xMin]) / $dbu + $band}]
set ::env(RTLMP_FENCE_LY) [expr {double([$core yMin]) / $dbu + $band}]
set ::env(RTLMP_FENCE_UX) [expr {double([$core xMax]) / $dbu - $band}]
set ::env(RTLMP_FENCE_UY) [expr {double([$core yMax]) / $dbu - $band}]
