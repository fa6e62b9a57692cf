../../../rtl/evb/gt_evb_out_pkg.sv
../../../rtl/evb/gt_evb_out_stream.sv
../../../rtl/evb/gt_evb_out.sv
