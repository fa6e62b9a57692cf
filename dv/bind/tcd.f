tcd/gt_tcd_chk.sv
tcd/gt_tcd_cov.sv
