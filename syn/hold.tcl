# ============================================================================
# hold.tcl : hold repair after the clock tree, without a buffer cap
# ============================================================================

# The 50 ps uncertainty also applies to hold, so at the fast corner most
# register-to-register paths with little logic need padding. The repair of
# the clock tree step stops at its cap of 20% new buffers on the larger
# units, so it is run again here with a higher cap, and the rows are
# legalized after it.

estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 80 -verbose
detailed_placement
check_placement -verbose
