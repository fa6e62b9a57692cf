gt_tet.sv
