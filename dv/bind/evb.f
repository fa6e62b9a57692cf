evb/gt_evb_queue_chk.sv
evb/gt_evb_core_chk.sv
evb/gt_evb_slots_chk.sv
evb/gt_evb_filter_chk.sv
evb/gt_evb_lane_chk.sv
evb/gt_evb_build_chk.sv
evb/gt_evb_fifo_chk.sv
evb/gt_evb_cov.sv
