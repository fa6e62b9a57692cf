l1b/gt_l1b_lbuf_chk.sv
l1b/gt_l1b_events_chk.sv
l1b/gt_l1b_slots_chk.sv
l1b/gt_l1b_runs_chk.sv
l1b/gt_l1b_cov.sv
