# The resizer stops hold repair at 20 % more cells, which leaves ports of the wide units
# short of the hold margin, so hold is repaired again here without that limit.
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
