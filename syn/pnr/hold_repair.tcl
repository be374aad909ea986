# The clock tree stage stops hold repair once it has added a fifth more
# buffers than the design had, too few for the short input and register
# paths under the clock uncertainty. The rest is repaired here, with no cap,
# so the routing stage starts from met hold.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
