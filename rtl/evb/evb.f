gt_evb_pkg.sv
gt_evb_queue.sv
gt_evb_slots.sv
gt_evb_filter.sv
gt_evb_lane.sv
gt_evb_build.sv
gt_evb_fifo.sv
gt_evb_core.sv
gt_evb_out_pkg.sv
gt_evb_out_stream.sv
gt_evb_out.sv
gt_evb.sv
