met/gt_met_chk.sv
met/gt_met_cov.sv
