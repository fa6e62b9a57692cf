# Synthesis of one top for the ASAP7 slow corner.
# argv: top, file of source paths, SDC, output folder, setup margin in ps, threads
lassign $argv top source_list sdc_file out_dir margin_ps threads

set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set macros {
  fakeram7_256x256 fakeram_256x128 fakeram7_64x256 fakeram_256x64 fakeram7_128x64
  fakeram7_256x32 fakeram7_256x34 fakeram_512x8 fakeram7_2048x39
}

# cells first, macros last, because the first library sets the units
foreach group {AO INVBUF OA SIMPLE SEQ} {
  read_liberty [lindex [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*] 0]
}
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set sources [split [string trim [read [open $source_list]]]]
read_rtl -top $top {*}$sources
set_design_rules -same_polarity
set_thread_count $threads
read_sdc $sdc_file

# the layout's share of the period is held back while the netlist is built, and given
# back before the reports, which time the SDC as written
set_clock_uncertainty -setup [expr {50 + $margin_ps}] [get_clocks clk]
synthesize -stages $out_dir/stages
set_clock_uncertainty -setup 50 [get_clocks clk]

write_verilog $out_dir/$top.v

# sections for the report reader
puts "== cell usage"
report_cell_usage -flat
puts "== area"
report_design_area
puts "== memories"
report_memories
puts "== setup wns"
report_wns -as_given
puts "== setup tns"
report_tns -as_given
puts "== endpoints"
report_checks -path_count 20 -format end -as_given
puts "== worst path"
report_checks -as_given
puts "== end"
