# The reset tree that repair builds is shorter than the clock tree, so the synchronized reset,
# which enters at the chip's minimum input delay, reaches the clears before the latest register
# clocks and misses removal. Buffers are added in series at the root of the reset net, after the
# clock tree, until the worst removal slack of both corners reaches the hold margin, while the
# worst recovery slack stays at or above it. They are kept from later repairs.
set reset_margin $::env(HOLD_SLACK_MARGIN)
set reset_buffer BUFx2_ASAP7_75t_R
set reset_limit 64
set ::sta_recovery_removal_checks_enabled 1

proc reset_worst {delay} {
  set worst 1e30
  foreach corner {WC BC} {
    foreach path [find_timing_paths -path_delay $delay -path_group asynchronous -corner $corner \
        -group_path_count 1] {
      set worst [expr {min($worst, [get_property $path slack])}]
    }
  }
  return $worst
}

set reset_added {}
set removal [reset_worst min]
set recovery [reset_worst max]
if {$removal >= 1e30 || $recovery >= 1e30} {
  error "reset delay: no timed recovery or removal path"
}
puts "reset delay: removal [format %.1f $removal] ps, recovery [format %.1f $recovery] ps"
while {$removal < $reset_margin && [llength $reset_added] < $reset_limit} {
  set root [get_nets -of_objects [get_ports rst_n]]
  set index [llength $reset_added]
  lappend reset_added [insert_buffer -buffer_cell $reset_buffer -net $root \
    -buffer_name reset_delay_$index -net_name reset_delay_$index]
  estimate_parasitics -placement
  set removal [reset_worst min]
  set recovery [reset_worst max]
  if {$recovery < $reset_margin} {
    puts "reset delay: recovery [format %.1f $recovery] ps under the margin, stopped"
    break
  }
}
puts "reset delay: [llength $reset_added] buffers, removal [format %.1f $removal] ps,\
  recovery [format %.1f $recovery] ps"
if {[llength $reset_added] > 0} {
  set_dont_touch $reset_added
  detailed_placement
  check_placement -verbose
}
