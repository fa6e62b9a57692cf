gt_csr_pkg.sv
gt_csr_apb.sv
gt_csr_ctrl.sv
gt_csr_status.sv
gt_csr_shadow.sv
gt_csr_scrub.sv
gt_csr_counters.sv
gt_csr_spy.sv
gt_csr_ldq.sv
gt_csr.sv
