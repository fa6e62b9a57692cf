srp/gt_srp_chk.sv
srp/gt_srp_lookup_chk.sv
srp/gt_srp_halo_port_chk.sv
srp/gt_srp_cov.sv
