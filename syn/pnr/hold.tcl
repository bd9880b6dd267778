# Hold repair after the clock tree, without the flow's cap on buffers. Many
# unit inputs go straight to a register, and their minimum input delay lies
# under the clock tree's insertion delay, so those paths alone used up the
# default cap of 20 % and left register-to-register paths unrepaired.
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
