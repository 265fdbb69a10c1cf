# A second hold repair with a larger buffer allowance runs after clock tree synthesis, because
# the 50 ps clock uncertainty also applies to hold and the larger units then need more hold
# buffers at the fast corner than the flow's own repair may insert.
log_cmd repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
log_cmd detailed_placement
check_placement -verbose
