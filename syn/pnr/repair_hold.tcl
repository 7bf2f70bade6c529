# The clock tree of a large unit is several hundred picoseconds deep, while an
# input may change 130 ps after the edge, so every input bit needs a chain of
# hold buffers. The flow's repair stops at a fifth of the cell count, so hold
# is repaired again here without that limit.
repair_timing -hold -hold_margin 0 -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
