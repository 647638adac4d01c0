# Hold repair after clock tree synthesis

# Repair hold again with a larger buffer allowance.
# The flow's own pass stops at a buffer count of about a tenth of the instances, which left
# thousands of flop-to-flop paths of the flop arrays under the margin at the fast corner.
estimate_parasitics -placement

# Go on to routing when the allowance runs out, so the hold that is left is timed at sign-off.
# The repair ends with an error at its buffer limit, which would stop the layout with no figures.
if {[catch {repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 40 \
      -verbose} message]} {
  puts "hold: repair stopped: $message"
}
detailed_placement
check_placement -verbose
