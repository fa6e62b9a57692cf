proc signoff_capture {command} {
  sta::redirect_string_begin
  uplevel 1 $command
  return [sta::redirect_string_end]
}

set cells 0
set macros 0
set physical 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER ENDCAP}} {
    incr physical
  } else {
    incr cells
  }
}

set out [open $::env(REPORTS_DIR)/6_signoff.rpt w]
puts $out "== cells"
puts $out "cells $cells macros $macros physical $physical"
puts $out "== routed"
puts $out "routed [design_is_routed]"
puts $out "== area"
puts $out [signoff_capture report_design_area]

# worst path of each corner and check, with the extracted parasitics of the final report
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    puts $out "== $corner $check"
    puts $out [signoff_capture [list report_checks -path_delay $delay -corner $corner \
      -path_group clk -group_path_count 1 -digits 1]]
  }
}

# Recovery and removal of the asynchronous clears at each corner. The unit's rst_n is the
# synchronized reset and is timed against clk, so a missing path means the reset went untimed.
set ::sta_recovery_removal_checks_enabled 1
foreach corner {WC BC} {
  foreach {check delay} {recovery max removal min} {
    puts $out "== $corner $check"
    puts $out [signoff_capture [list report_checks -path_delay $delay -corner $corner \
      -path_group asynchronous -group_path_count 1 -digits 1]]
  }
}

# earliest and latest register clock of each corner, the bound of the launching latency that
# the SDC states for a unit's inputs
foreach corner {WC BC} {
  puts $out "== $corner clock latency"
  puts $out [signoff_capture [list report_clock_latency -clock clk -corner $corner -digits 1]]
}

# latest hold delay of a data input, to show that the stated latency took effect
set latest_hold 0
foreach port [all_inputs -no_clocks] {
  set arrival [get_property $port arrival_min]
  if {[string is double -strict $arrival] && $arrival < 1e30 && $arrival > $latest_hold} {
    set latest_hold $arrival
  }
}
puts $out "== input hold delay"
puts $out "latest [format %.1f $latest_hold]"
puts $out "== end"
close $out
