top/gt_top_cov.sv
