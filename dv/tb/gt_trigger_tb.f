-F ../../rtl/gt_top.f
+incdir+.
../models/gt_tl_phy_model.sv
../models/gt_timing_rx_model.sv
../models/gt_halo_model.sv
gt_trigger_monitor.sv
gt_tp_monitor.sv
gt_trigger_tb.sv
