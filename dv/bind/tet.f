tet/gt_tet_chk.sv
