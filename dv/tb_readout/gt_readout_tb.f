-F ../../rtl/gt_top.f
+incdir+../tb
../models/gt_rl_fe_model.sv
../models/gt_timing_rx_model.sv
../models/gt_halo_model.sv
gt_axis_sink.sv
gt_ldq_sink.sv
gt_readout_monitor.sv
../tb/gt_tp_monitor.sv
gt_readout_tb.sv
