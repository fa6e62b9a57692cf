cal/gt_cal_chk.sv
