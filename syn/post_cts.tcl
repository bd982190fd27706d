# second hold repair on estimated wires, with the buffer cap raised so that a
# large repair is never cut short
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement
