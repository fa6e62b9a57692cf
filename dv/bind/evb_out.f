evb/gt_evb_out_chk.sv
evb/gt_evb_out_cov.sv
