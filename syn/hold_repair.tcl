# HOLD REPAIR
# The flow's hold repair stops once buffers reach a fifth of the cells. Enabled register
# arrays, whose output loops back to their input through one mux, need a buffer each at
# the fast corner, so the limit is raised to half before routing.
source $::env(MACRO_HOLD_TCL)
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 50 -verbose
source $::env(MACRO_HOLD_TCL)
detailed_placement
check_placement -verbose
