gt_ldq_admit.sv
gt_ldq_writer.sv
gt_ldq_reader.sv
gt_ldq.sv
