ldq/gt_ldq_chk.sv
ldq/gt_ldq_writer_chk.sv
ldq/gt_ldq_cov.sv
