gt_cal.sv
