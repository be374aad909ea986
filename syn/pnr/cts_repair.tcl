# The flow's own repair after the clock tree is skipped, because it would run
# before the port clock takes the tree's latency. It runs here instead.
source [file join [file dirname [info script]] port_latency.tcl]

# PORT CLOCK
port_latency_modes $::env(RESULTS_DIR)/3_place.sdc
estimate_parasitics -placement
foreach line [port_latency_align] {
  puts $line
}

# SETUP AND HOLD
repair_timing_helper
detailed_placement

# The flow's repair stops hold repair once it has added a fifth more buffers
# than the design had, too few for the short input and register paths under
# the clock uncertainty. The rest is repaired here, with no cap, so the
# routing stage starts from met hold.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
