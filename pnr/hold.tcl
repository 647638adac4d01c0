# Hold repair after clock tree synthesis

# Repair hold again with a larger buffer allowance.
# The flow's own pass stops at a buffer count of about a tenth of the instances, which left
# thousands of flop-to-flop paths of the flop arrays under the margin at the fast corner.
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 40 -verbose
detailed_placement
check_placement -verbose
