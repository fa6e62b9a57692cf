gt_rin_pkg.sv
gt_rin_parse.sv
gt_rin_slots.sv
gt_rin_zs.sv
gt_rin_time.sv
gt_rin_derand.sv
gt_rin.sv
