# Hold repair after the clock tree

# Repair hold once more with a larger buffer budget
# Register stages with a single gate between them (the sorter's exchange
# stages, the comparator trees) need a hold buffer at nearly every register
# under the 50 ps clock uncertainty, which is more than the flow's own repair
# may insert.
set hold_margin 0
if {[info exists ::env(HOLD_SLACK_MARGIN)]} {
  set hold_margin $::env(HOLD_SLACK_MARGIN)
}
repair_timing -hold -hold_margin $hold_margin -max_buffer_percent 60 -verbose

# Legalize the new buffers
detailed_placement
check_placement -verbose
