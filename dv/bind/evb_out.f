evb/gt_evb_out_chk.sv
