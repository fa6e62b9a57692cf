../../../rtl/evb/gt_evb_pkg.sv
../../../rtl/evb/gt_evb_queue.sv
../../../rtl/evb/gt_evb_slots.sv
../../../rtl/evb/gt_evb_filter.sv
../../../rtl/evb/gt_evb_lane.sv
../../../rtl/evb/gt_evb_build.sv
../../../rtl/evb/gt_evb_fifo.sv
../../../rtl/evb/gt_evb_core.sv
