gt_model_tb.sv
