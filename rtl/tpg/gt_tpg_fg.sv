module gt_tpg_fg
  import gt_pkg::*;
  import gt_tpg_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        ctl_fg_valid_s7,
    input  logic                                        ctl_fg_valid_s8,
    input  logic                                        ctl_fg_valid_s9,
    input  gt_tpg_fg_cfg_t                              cfg_fg_settings_s7,
    input  logic             [NUM_TOWERS-1:0][ET_W-1:0] tower_et_s7,
    input  gt_tpg_fg_pairs_t [NUM_TOWERS-1:0]           tower_fg_pairs_s7,
    // held until the next crossing
    output logic             [NUM_TOWERS-1:0]           fg_prim_fine_grain_s10
);

  logic [NUM_TOWERS-1:0][ET_PARTS-1:0][RATIO_PARTS-1:0][FG_PART_W-1:0] part_s7;
  logic [NUM_TOWERS-1:0][ET_PARTS-1:0][RATIO_PARTS-1:0][FG_PART_W-1:0] part_s8;
  logic [NUM_TOWERS-1:0] above_min_s7;
  logic [NUM_TOWERS-1:0] above_min_s8;
  logic [NUM_TOWERS-1:0] above_min_s9;
  logic [NUM_TOWERS-1:0][1:0][STRIP_PAIR_W-1:0] pair_s8;
  logic [NUM_TOWERS-1:0][STRIP_PAIR_W-1:0] best_s8;
  logic [NUM_TOWERS-1:0][STRIP_PAIR_W-1:0] best_s9;
  logic [NUM_TOWERS-1:0][FG_SCALED_W-1:0] scaled_et_s8;
  logic [NUM_TOWERS-1:0][FG_SCALED_W-1:0] scaled_et_s9;
  logic [NUM_TOWERS-1:0] fine_grain_s9;

  // Ratio times Et as products of a byte of Et and half of the ratio. Each
  // has a short carry chain, because Et and the ratio reach many readers.
  always_comb begin
    for (int t = 0; t < NUM_TOWERS; t++) begin
      for (int m = 0; m < ET_PARTS; m++) begin
        for (int k = 0; k < RATIO_PARTS; k++) begin
          part_s7[t][m][k] = FG_PART_W'(tower_et_s7[t][ET_PART_W*m+:ET_PART_W]) *
              FG_PART_W'(cfg_fg_settings_s7.ratio[RATIO_PART_W*k+:RATIO_PART_W]);
        end
      end
      above_min_s7[t] = tower_et_s7[t] > cfg_fg_settings_s7.min_et;
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_fg_valid_s7) begin
      part_s8      <= part_s7;
      above_min_s8 <= above_min_s7;
    end
  end

  // The pairs are held until the next crossing, so the best pair is formed
  // a stage late, beside the sum of the partial products.
  always_comb begin
    for (int t = 0; t < NUM_TOWERS; t++) begin
      pair_s8[t][0] = tower_fg_pairs_s7[t].first_larger[0] ? tower_fg_pairs_s7[t].adjacent[0] :
          tower_fg_pairs_s7[t].adjacent[1];
      pair_s8[t][1] = tower_fg_pairs_s7[t].first_larger[1] ? tower_fg_pairs_s7[t].adjacent[2] :
          tower_fg_pairs_s7[t].adjacent[3];
      best_s8[t] = (pair_s8[t][0] > pair_s8[t][1]) ? pair_s8[t][0] : pair_s8[t][1];
      scaled_et_s8[t] = '0;
      for (int m = 0; m < ET_PARTS; m++) begin
        for (int k = 0; k < RATIO_PARTS; k++) begin
          scaled_et_s8[t] += FG_SCALED_W'(part_s8[t][m][k]) << (ET_PART_W * m + RATIO_PART_W * k);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_fg_valid_s8) begin
      best_s9      <= best_s8;
      scaled_et_s9 <= scaled_et_s8;
      above_min_s9 <= above_min_s8;
    end
  end

  // 256 x best against ratio x Et
  always_comb begin
    for (int t = 0; t < NUM_TOWERS; t++) begin
      fine_grain_s9[t] = above_min_s9[t] &&
          ({best_s9[t], FG_BEST_SCALE'(0)} < (FG_SCALED_W + 1)'(scaled_et_s9[t]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fg_prim_fine_grain_s10 <= '0;
    end else if (ctl_fg_valid_s9) begin
      fg_prim_fine_grain_s10 <= fine_grain_s9;
    end
  end

endmodule
