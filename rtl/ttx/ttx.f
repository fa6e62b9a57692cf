gt_ttx.sv
