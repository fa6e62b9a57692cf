-F ../../build/gls/netlist.f
../../rtl/pkg/gt_pkg.sv
+incdir+../tb
../models/gt_tl_phy_model.sv
../models/gt_timing_rx_model.sv
../models/gt_halo_model.sv
../tb/gt_trigger_monitor.sv
../tb/gt_tp_monitor.sv
../tb/gt_trigger_tb.sv
