# Static timing of the synthesized netlist at one corner, with ideal clocks and no wires,
# before placement: setup at the slow corner, hold at the fast corner, and recovery and
# removal of the asynchronous clears at both.
# environment: STA_NETLIST, STA_TOP, STA_SDC, STA_CORNER (slow or fast), STA_RESET_REGISTER
# and STA_RESET_FIRST (the reset synchronizer's output register and first stage)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set corner $::env(STA_CORNER)
set tag [dict get {slow SS fast FF} $corner]

foreach {group date} {AO 211120 INVBUF 220122 OA 211120 SIMPLE 211120} {
  read_liberty [lindex [glob $lib_dir/asap7sc7p5t_${group}_RVT_${tag}_nldm_${date}.lib*] 0]
}
read_liberty $lib_dir/asap7sc7p5t_SEQ_RVT_${tag}_nldm_220123.lib

# the macros have one characterized corner, which serves both
foreach macro {
  fakeram7_256x256 fakeram_256x128 fakeram7_64x256 fakeram_256x64 fakeram7_128x64
  fakeram7_256x32 fakeram7_256x34 fakeram_512x8 fakeram7_2048x39
} {
  read_liberty $lib_dir/$macro.lib
}

read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

# data pins first
set sta_recovery_removal_checks_enabled 0
if {$corner eq "slow"} {
  puts "== $corner setup"
  report_worst_slack -max -digits 1
  report_tns -max -digits 1
} else {
  puts "== $corner hold"
  report_worst_slack -min -digits 1
  report_tns -min -digits 1
  puts "== $corner hold endpoints"
  report_checks -path_delay min -group_path_count 10 -format end -digits 1
}

# The synchronized reset leaves its register, through an inverter or buffer chain, on one
# unbuffered net to every asynchronous clear, which the layout builds into a tree as it does
# the clock. Like the clock here, that network is taken as ideal: the register gets the
# clock-to-output delay and output transition of the synchronizer's first stage, which drives
# one pin, and the inverters and buffers of the chain pass it on with no delay.
set release [get_cells -quiet $::env(STA_RESET_REGISTER)]
set first [get_cells -quiet $::env(STA_RESET_FIRST)]
if {[llength $release] != 1 || [llength $first] != 1} {
  puts "== error"
  puts "no single reset register $::env(STA_RESET_REGISTER) and first stage $::env(STA_RESET_FIRST)"
  exit 1
}
set first_out [get_pins -of_objects $first -filter "direction == output"]
set release_out [get_pins -of_objects $release -filter "direction == output"]
set release_clock [get_pins -of_objects $release -filter "direction == input && is_clock"]
foreach extreme {max min} {
  set slew($extreme) [get_property $first_out slew_$extreme]
  foreach edge {rise fall} {
    set delay [get_property $first_out arrival_${extreme}_$edge]
    set_assigned_delay -cell -$edge -$extreme -from $release_clock -to $release_out $delay
    set_assigned_transition -$edge -$extreme $slew($extreme) $release_out
  }
}
set driver $release_out
while {1} {
  set loads [get_pins -of_objects [get_nets -of_objects $driver] -filter "direction == input"]
  if {[llength $loads] != 1} {
    break
  }
  set cell [get_cells -of_objects $loads]
  if {![string match {[IB][NU][VF]*} [get_property $cell ref_name]]} {
    break
  }
  set driver [get_pins -of_objects $cell -filter "direction == output"]
  foreach extreme {max min} {
    foreach edge {rise fall} {
      set_assigned_delay -cell -$edge -$extreme -from $loads -to $driver 0
      set_assigned_transition -$edge -$extreme $slew($extreme) $driver
    }
  }
}
puts "== $corner reset network"
puts "[llength [get_pins -of_objects [get_nets -of_objects $driver] -filter "direction == input"]] pins"

set sta_recovery_removal_checks_enabled 1
foreach {check delay} {recovery max removal min} {
  puts "== $corner $check"
  report_checks -path_delay $delay -path_group asynchronous -group_path_count 1 -digits 1
}
puts "== end"
