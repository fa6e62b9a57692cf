gt_clu_pkg.sv
gt_clu.sv
