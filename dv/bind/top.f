top/gt_top_cal_cov.sv
