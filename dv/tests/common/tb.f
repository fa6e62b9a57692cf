gt_crc_tb.sv
gt_secded_tb.sv
