lrx/gt_lrx_chk.sv
lrx/gt_lrx_cov.sv
