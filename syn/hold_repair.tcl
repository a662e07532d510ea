# Second hold pass
# Every input bit of a unit arrives 20 ps after the ideal edge against a propagated clock, so hold
# padding runs past the flow's default budget of buffers on blocks with wide ports.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60
detailed_placement
check_placement -verbose
