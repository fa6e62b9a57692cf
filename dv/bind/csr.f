csr/gt_csr_chk.sv
csr/gt_csr_spy_chk.sv
csr/gt_csr_counters_chk.sv
csr/gt_csr_cov.sv
csr/gt_csr_spy_cov.sv
