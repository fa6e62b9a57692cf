gt_tcd_throttle.sv
gt_tcd.sv
