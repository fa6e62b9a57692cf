ldq/gt_ldq_chk.sv
ldq/gt_ldq_writer_chk.sv
ldq/gt_ldq_select_chk.sv
ldq/gt_ldq_cov.sv
ldq/gt_ldq_reader_chk.sv
