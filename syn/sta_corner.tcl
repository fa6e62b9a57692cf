# Static timing of the synthesized netlist at one corner, with ideal clocks and no wires,
# before placement: setup at the slow corner, hold at the fast corner.
# environment: STA_NETLIST, STA_TOP, STA_SDC, STA_CORNER (slow or fast)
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

# The synchronized reset reaches every flop on one unbuffered net until the layout builds
# its tree, so recovery and removal are timed after placement and only data pins here.
set sta_recovery_removal_checks_enabled 0

read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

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
puts "== end"
