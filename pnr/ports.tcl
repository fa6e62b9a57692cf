# environment: PORTS_RESULTS (results folder of the layout), PORTS_NAMES (output ports),
# PORTS_MACROS (macro Liberty names), FLOW_HOME
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set results $::env(PORTS_RESULTS)

# the libraries of the layout's two corners
define_corners WC BC
foreach {corner tag} {WC SS BC FF} {
  foreach {group date} {AO 211120 INVBUF 220122 OA 211120 SIMPLE 211120} {
    read_liberty -corner $corner \
      [lindex [glob $lib_dir/asap7sc7p5t_${group}_RVT_${tag}_nldm_${date}.lib*] 0]
  }
  read_liberty -corner $corner $lib_dir/asap7sc7p5t_SEQ_RVT_${tag}_nldm_220123.lib
  foreach macro $::env(PORTS_MACROS) {
    read_liberty -corner $corner $lib_dir/$macro.lib
  }
}

# the final design, its constraints with the propagated clock, and the extracted wires
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
read_spef $results/6_final.spef

proc report_bits {title delay corner from bits} {
  puts "== $title"
  report_checks -path_delay $delay -corner $corner {*}$from -to $bits -format end \
    -group_path_count [llength $bits] -endpoint_path_count 1 -digits 1
}

set inputs [all_inputs -no_clocks]
set buses [dict create]
foreach port $inputs {
  dict set buses [regsub {\[\d+\]$} [get_full_name $port] ""] 1
}

# With every input at the ideal edge, the arrival of a path from an input is the delay
# through the unit alone, which adds to the arrival of the unit that drives that input.
set_input_delay 0 -clock clk $inputs
foreach name $::env(PORTS_NAMES) {
  set bits [get_ports -quiet $name]
  puts "== $name bits"
  puts [llength $bits]
  if {[llength $bits] == 0} {
    continue
  }
  set through {}
  if {[llength [find_timing_paths -path_delay min -corner BC -from $inputs -to $bits]] > 0} {
    foreach bus [dict keys $buses] {
      set from [list -from [get_ports $bus]]
      if {[llength [find_timing_paths -path_delay min -corner BC {*}$from -to $bits]] > 0} {
        lappend through $bus
        report_bits "$name through $bus BC min" min BC $from $bits
        report_bits "$name through $bus WC max" max WC $from $bits
      }
    }
  }
  puts "== $name through"
  puts $through
}

# earliest arrival of every bit at BC and latest at WC from a register or macro, and the
# worst path of each
set_false_path -from $inputs
foreach name $::env(PORTS_NAMES) {
  set bits [get_ports -quiet $name]
  if {[llength $bits] == 0} {
    continue
  }
  foreach {corner delay} {BC min WC max} {
    report_bits "$name $corner $delay" $delay $corner {} $bits
    puts "== $name $corner $delay path"
    report_checks -path_delay $delay -corner $corner -to $bits -group_path_count 1 -digits 1
  }
}
puts "== end"
