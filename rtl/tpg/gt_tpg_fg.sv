module gt_tpg_fg
  import gt_pkg::*;
  import gt_tpg_pkg::*;
(
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  logic                                                        ctl_fg_valid_s7,
    input  logic                                                        ctl_fg_valid_s8,
    input  gt_tpg_fg_cfg_t                                              cfg_fg_settings_s7,
    input  logic           [NUM_TOWERS-1:0][ET_W-1:0]                   tower_et_s7,
    input  logic           [NUM_TOWERS-1:0][     1:0][STRIP_PAIR_W-1:0] tower_fg_pair_s7,
    // held until the next crossing
    output logic           [NUM_TOWERS-1:0]                             fg_prim_fine_grain_s9
);

  logic [NUM_TOWERS-1:0][STRIP_PAIR_W-1:0] best_s7;
  logic [NUM_TOWERS-1:0][STRIP_PAIR_W-1:0] best_s8;
  logic [NUM_TOWERS-1:0][FG_SCALED_W-1:0] scaled_et_s7;
  logic [NUM_TOWERS-1:0][FG_SCALED_W-1:0] scaled_et_s8;
  logic [NUM_TOWERS-1:0] above_min_s7;
  logic [NUM_TOWERS-1:0] above_min_s8;
  logic [NUM_TOWERS-1:0] fine_grain_s8;

  // best pair, ratio times Et and the minimum
  always_comb begin
    for (int t = 0; t < NUM_TOWERS; t++) begin
      best_s7[t] = (tower_fg_pair_s7[t][0] > tower_fg_pair_s7[t][1]) ? tower_fg_pair_s7[t][0] :
          tower_fg_pair_s7[t][1];
      scaled_et_s7[t] = FG_SCALED_W'(cfg_fg_settings_s7.ratio) * FG_SCALED_W'(tower_et_s7[t]);
      above_min_s7[t] = tower_et_s7[t] > cfg_fg_settings_s7.min_et;
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_fg_valid_s7) begin
      best_s8      <= best_s7;
      scaled_et_s8 <= scaled_et_s7;
      above_min_s8 <= above_min_s7;
    end
  end

  // 256 x best against ratio x Et
  always_comb begin
    for (int t = 0; t < NUM_TOWERS; t++) begin
      fine_grain_s8[t] = above_min_s8[t] &&
          ({best_s8[t], FG_BEST_SCALE'(0)} < (FG_SCALED_W + 1)'(scaled_et_s8[t]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fg_prim_fine_grain_s9 <= '0;
    end else if (ctl_fg_valid_s8) begin
      fg_prim_fine_grain_s9 <= fine_grain_s8;
    end
  end

endmodule
