bxa/gt_bxa_chk.sv
bxa/gt_bxa_hist_chk.sv
bxa/gt_bxa_cov.sv
