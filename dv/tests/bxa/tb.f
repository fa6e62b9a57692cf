gt_bxa_tb.sv
