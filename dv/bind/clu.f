clu/gt_clu_chk.sv
clu/gt_clu_cov.sv
