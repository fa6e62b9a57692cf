gt_met.sv
