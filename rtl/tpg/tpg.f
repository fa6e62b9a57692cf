gt_tpg_pkg.sv
gt_tpg_history.sv
gt_tpg_engine.sv
gt_tpg_cfg.sv
gt_tpg_tower.sv
gt_tpg_fg.sv
gt_tpg_compress.sv
gt_tpg.sv
