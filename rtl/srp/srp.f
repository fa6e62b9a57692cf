gt_srp_pkg.sv
gt_srp_class.sv
gt_srp_halo_port.sv
gt_srp_lookup.sv
gt_srp_flags.sv
gt_srp.sv
