-F ../../../rtl/common.f
-F ../../../rtl/tpg/tpg.f
gt_tpg_tb.sv
