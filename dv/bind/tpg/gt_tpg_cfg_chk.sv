module gt_tpg_cfg_chk
  import gt_pkg::*;
  import gt_tpg_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         ctl_cfg_load_taps,
    input logic                                         ctl_cfg_load_shift,
    input logic                                         ctl_cfg_load_tower,
    input logic           [    NUM_TAPS-1:0][TAP_W-1:0] cfg_engine_taps,
    input logic           [     SHIFT_W-1:0]            cfg_engine_shift,
    input gt_tpg_fg_cfg_t                               cfg_fg_settings,
    input gt_segment_t    [NUM_SEGMENTS-1:0]            cfg_compress_segment
);

  bit started_q;
  always_ff @(posedge clk) started_q <= 1'b1;

  // copies change only when loaded
  taps_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && $past(
      rst_n
  ) && !$past(
      ctl_cfg_load_taps
  ) |-> $stable(
      cfg_engine_taps
  ));

  shift_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && $past(
      rst_n
  ) && !$past(
      ctl_cfg_load_shift
  ) |-> $stable(
      cfg_engine_shift
  ));

  tower_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && $past(
      rst_n
  ) && !$past(
      ctl_cfg_load_tower
  ) |-> $stable(
      {cfg_fg_settings, cfg_compress_segment}
  ));

endmodule

bind gt_tpg_cfg gt_tpg_cfg_chk u_gt_tpg_cfg_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctl_cfg_load_taps   (ctl_cfg_load_taps),
    .ctl_cfg_load_shift  (ctl_cfg_load_shift),
    .ctl_cfg_load_tower  (ctl_cfg_load_tower),
    .cfg_engine_taps     (cfg_engine_taps),
    .cfg_engine_shift    (cfg_engine_shift),
    .cfg_fg_settings     (cfg_fg_settings),
    .cfg_compress_segment(cfg_compress_segment)
);
