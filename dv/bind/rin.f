rin/gt_rin_chk.sv
rin/gt_rin_slots_chk.sv
rin/gt_rin_cov.sv
rin/gt_rin_zs_chk.sv
