top/gt_top_cov.sv
top/gt_top_cal_cov.sv
top/gt_top_cal_chk.sv
top/gt_top_met_cov.sv
