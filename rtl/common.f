pkg/gt_pkg.sv
pkg/gt_regs_pkg.sv
common/gt_secded_pkg.sv
common/gt_ram_sp.sv
common/gt_fifo_sync.sv
common/gt_secded_enc.sv
common/gt_secded_dec.sv
common/gt_crc16_w16.sv
common/gt_crc16_w32.sv
common/gt_crc32_w32.sv
common/gt_crc32_w128.sv
common/gt_rst_sync.sv
