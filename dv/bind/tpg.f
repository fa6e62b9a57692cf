tpg/gt_tpg_chk.sv
tpg/gt_tpg_engine_chk.sv
tpg/gt_tpg_cfg_chk.sv
