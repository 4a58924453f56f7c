# Hold repair of the clock tree step stops at 20 % more cells, which most
# units reach, because the 50 ps of clock uncertainty also apply to hold. The
# same repair is run to the end here without that cap, and the new cells are
# legalized.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100
detailed_placement
check_placement
