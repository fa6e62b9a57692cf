lrx/gt_lrx_chk.sv
