# Reset nets reach the layout unbuffered, so their huge fanout would steer repair and
# placement before the tree and repair steps buffer them. Only data pins are timed until then.
set ::sta_recovery_removal_checks_enabled 0
