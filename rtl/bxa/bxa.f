gt_bxa_pkg.sv
gt_bxa_ring.sv
gt_bxa_hist.sv
gt_bxa_gap.sv
gt_bxa.sv
