common/gt_fifo_sync_chk.sv
common/gt_ram_sp_chk.sv
