gt_l1b_pkg.sv
gt_l1b_lbuf.sv
gt_l1b_events.sv
gt_l1b_runs.sv
gt_l1b_slots.sv
gt_l1b.sv
