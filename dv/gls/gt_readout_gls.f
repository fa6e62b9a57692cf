-F ../../build/gls/netlist.f
../../rtl/pkg/gt_pkg.sv
+incdir+../tb
../models/gt_rl_fe_model.sv
../models/gt_timing_rx_model.sv
../models/gt_halo_model.sv
../tb_readout/gt_axis_sink.sv
../tb_readout/gt_ldq_sink.sv
../tb_readout/gt_readout_monitor.sv
../tb/gt_tp_monitor.sv
../tb_readout/gt_readout_tb.sv
