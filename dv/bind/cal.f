cal/gt_cal_chk.sv
cal/gt_cal_cov.sv
