gt_met_pkg.sv
gt_met.sv
