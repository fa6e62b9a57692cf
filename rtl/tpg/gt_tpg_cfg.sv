module gt_tpg_cfg
  import gt_pkg::*;
  import gt_tpg_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // the engines keep their own copies of the strip map
    input  gt_tpg_cfg_t                                  csr_tpg_cfg,
    // verilator lint_on UNUSEDSIGNAL
    // the crossing with the BC0 tag enters the stage
    input  logic                                         ctl_cfg_load_taps,
    input  logic                                         ctl_cfg_load_shift,
    input  logic                                         ctl_cfg_load_tower,
    // stage copies
    output logic           [    NUM_TAPS-1:0][TAP_W-1:0] cfg_engine_taps,
    output logic           [     SHIFT_W-1:0]            cfg_engine_shift,
    output gt_tpg_fg_cfg_t                               cfg_fg_settings,
    output gt_segment_t    [NUM_SEGMENTS-1:0]            cfg_compress_segment
);

  localparam gt_tpg_cfg_t CfgReset = tpg_cfg_reset();

  logic [NUM_TAPS-1:0][TAP_W-1:0] taps_applied;

  // the oldest tap is dropped here rather than in every engine
  always_comb begin
    taps_applied = csr_tpg_cfg.taps;
    if (csr_tpg_cfg.five_tap) begin
      taps_applied[NUM_TAPS-1] = '0;
    end
  end

  // taps, product stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_engine_taps <= CfgReset.taps;
    end else if (ctl_cfg_load_taps) begin
      cfg_engine_taps <= taps_applied;
    end
  end

  // shift, scale stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_engine_shift <= CfgReset.shift;
    end else if (ctl_cfg_load_shift) begin
      cfg_engine_shift <= csr_tpg_cfg.shift;
    end
  end

  // fine grain and compression, tower stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_fg_settings.ratio  <= CfgReset.fg_ratio;
      cfg_fg_settings.min_et <= CfgReset.fg_min_et;
      cfg_compress_segment   <= CfgReset.segment;
    end else if (ctl_cfg_load_tower) begin
      cfg_fg_settings.ratio  <= csr_tpg_cfg.fg_ratio;
      cfg_fg_settings.min_et <= csr_tpg_cfg.fg_min_et;
      cfg_compress_segment   <= csr_tpg_cfg.segment;
    end
  end

endmodule
