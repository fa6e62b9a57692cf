# a second hold repair after the clock tree with a larger buffer allowance, for the units
# that set HOLD_BUFFER_PERCENT
if {[info exists ::env(HOLD_BUFFER_PERCENT)]} {
  repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) \
    -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) -verbose
  detailed_placement
  check_placement -verbose
}
