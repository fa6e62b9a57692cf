tcd/gt_tcd_chk.sv
