ttx/gt_ttx_chk.sv
