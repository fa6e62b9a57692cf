gt_lrx_pkg.sv
gt_lrx_check.sv
gt_lrx.sv
