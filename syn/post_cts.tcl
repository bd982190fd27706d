# the clock uncertainty also applies to hold, so most short register paths need
# padding, and hold repair goes on past the default buffer cap
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement
