module gt_clu
  import gt_pkg::*;
  import gt_clu_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  gt_clu_cfg_t    csr_clu_cfg,
    input  gt_tower_et_t   tpg_clu_et,
    input  logic           tpg_clu_et_valid,
    // verilator lint_off UNUSEDSIGNAL
    // only the fine-grain bits are taken from the primitives
    input  gt_prim_t       tpg_clu_prim,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           tpg_clu_prim_valid,
    output gt_candidates_t clu_cand,
    output logic           clu_cand_valid
);

  localparam logic [ET_W-1:0] EtMax = '1;
  localparam logic [CAND_ENERGY_W-1:0] EnergyMax = '1;
  localparam logic [ISO_SCALE_W-1:0] IsoScaleFull = ISO_SCALE_W'(1 << ISO_FRAC_W);

  // register reset values of CLU_SEED and CLU_CFG
  localparam logic [ET_W-1:0] SeedThrReset =
      gt_regs_pkg::CLU_SEED_RESET[gt_regs_pkg::CLU_SEED_VALUE_LSB+:ET_W];
  localparam logic [SHIFT_W-1:0] ShiftReset =
      gt_regs_pkg::CLU_CFG_RESET[gt_regs_pkg::CLU_CFG_SHIFT_LSB+:SHIFT_W];
  localparam logic [ISO_FRAC_W-1:0] IsoFracReset =
      gt_regs_pkg::CLU_CFG_RESET[gt_regs_pkg::CLU_CFG_ISO_FRAC_LSB+:ISO_FRAC_W];

  logic                                                               valid_s1_q;
  logic                                                               valid_s2_q;
  logic                                                               valid_s3_q;
  logic                                                               valid_s4_q;
  logic                                                               valid_s5_q;
  logic                                                               valid_s6_q;
  logic                                                               valid_s7_q;

  gt_xing_tag_t                                                       tag_s1_q;
  gt_xing_tag_t                                                       tag_s2_q;
  gt_xing_tag_t                                                       tag_s3_q;
  gt_xing_tag_t                                                       tag_s4_q;
  gt_xing_tag_t                                                       tag_s5_q;
  gt_xing_tag_t                                                       tag_s6_q;

  // stage copies of the settings
  logic                                                               seed_load_s0;
  logic                                                               energy_load_s2;
  logic           [          ET_W-1:0]                                seed_thr_q;
  logic           [       SHIFT_W-1:0]                                shift_q;
  logic           [   ISO_SCALE_W-1:0]                                iso_scale_q;

  // towers as they arrive
  logic           [    NUM_TOWERS-1:0][         ET_W-1:0]             et_s1_q;
  logic           [    NUM_TOWERS-1:0]                                error_s1_q;

  // local maxima, row sums and pairs
  logic           [    NUM_TOWERS-1:0][   NUM_BEFORE-1:0]             beats_before_s1;
  logic           [    NUM_TOWERS-1:0]                                local_max_s1;
  logic           [    NUM_TOWERS-1:0]                                saturated_s1;
  logic           [    NUM_TOWERS-1:0]                                saturated3_s1;
  logic           [    NUM_TOWERS-1:0]                                error3_s1;
  logic           [    NUM_TOWERS-1:0][         ET_W-1:0]             west_s1;
  logic           [    NUM_TOWERS-1:0][         ET_W-1:0]             east_s1;
  logic           [    NUM_TOWERS-1:0][    ROW_SUM_W-1:0]             row_sum_s1;
  logic           [      NUM_ROWS-1:0][    NUM_PAIRS-1:0][PAIR_W-1:0] pair_s1;
  logic           [    NUM_TOWERS-1:0]                                local_max_s2_q;
  logic           [    NUM_TOWERS-1:0]                                above_thr_s2_q;
  logic           [    NUM_TOWERS-1:0]                                saturated3_s2_q;
  logic           [    NUM_TOWERS-1:0]                                error3_s2_q;
  logic           [    NUM_TOWERS-1:0][    ROW_SUM_W-1:0]             row_sum_s2_q;
  logic           [      NUM_ROWS-1:0][    NUM_PAIRS-1:0][PAIR_W-1:0] pair_s2_q;

  // seeds and sums
  logic           [    NUM_TOWERS-1:0]                                seed_s2;
  logic           [    NUM_TOWERS-1:0][    ROW_SUM_W-1:0]             north_s2;
  logic           [    NUM_TOWERS-1:0][    ROW_SUM_W-1:0]             south_s2;
  logic           [    NUM_TOWERS-1:0][CLUSTER_SUM_W-1:0]             cluster_sum_s2;
  logic           [ NUM_CORE_ROWS-1:0][    NUM_PAIRS-1:0][CORE_W-1:0] quad_s2;
  logic           [    NUM_TOWERS-1:0][  ROW_COUNT_W-1:0]             row_before_s2;
  logic           [      NUM_ROWS-1:0][  ROW_COUNT_W-1:0]             row_total_s2;
  logic           [    NUM_TOWERS-1:0]                                seed_s3_q;
  logic           [    NUM_TOWERS-1:0]                                saturated3_s3_q;
  logic           [    NUM_TOWERS-1:0]                                error3_s3_q;
  logic           [    NUM_TOWERS-1:0][CLUSTER_SUM_W-1:0]             cluster_sum_s3_q;
  logic           [ NUM_CORE_ROWS-1:0][    NUM_PAIRS-1:0][CORE_W-1:0] quad_s3_q;
  logic           [    NUM_TOWERS-1:0][  ROW_COUNT_W-1:0]             row_before_s3_q;
  logic           [      NUM_ROWS-1:0][  ROW_COUNT_W-1:0]             row_total_s3_q;

  // energy, core and position
  logic           [    NUM_TOWERS-1:0][CLUSTER_SUM_W-1:0]             shifted_s3;
  logic           [    NUM_TOWERS-1:0][CAND_ENERGY_W-1:0]             energy_s3;
  logic           [  NUM_INTERIOR-1:0][    NUM_QUADS-1:0][CORE_W-1:0] core_quad_s3;
  logic           [  NUM_INTERIOR-1:0][       CORE_W-1:0]             core_s3;
  logic           [  NUM_INTERIOR-1:0][ISO_PRODUCT_W-1:0]             iso_product_s3;
  logic           [      NUM_ROWS-1:0][ SEED_COUNT_W-1:0]             row_offset_s3;
  logic           [  SEED_COUNT_W-1:0]                                seed_count_s3;
  logic           [MAX_CANDIDATES-1:0][   NUM_TOWERS-1:0]             select_s3;
  logic           [    NUM_TOWERS-1:0]                                error3_s4_q;
  logic           [    NUM_TOWERS-1:0][CAND_ENERGY_W-1:0]             energy_s4_q;
  logic           [  NUM_INTERIOR-1:0][       CORE_W-1:0]             core_s4_q;
  logic           [  NUM_INTERIOR-1:0][ISO_PRODUCT_W-1:0]             iso_product_s4_q;
  logic           [MAX_CANDIDATES-1:0][   NUM_TOWERS-1:0]             select_s4_q;
  logic           [  CAND_COUNT_W-1:0]                                count_s4_q;

  // tower words
  gt_clu_word_t   [    NUM_TOWERS-1:0]                                word_s4;
  gt_clu_word_t   [    NUM_TOWERS-1:0]                                word_s5_q;
  logic           [MAX_CANDIDATES-1:0][   NUM_TOWERS-1:0]             select_s5_q;
  logic           [  CAND_COUNT_W-1:0]                                count_s5_q;

  // compaction
  gt_clu_word_t   [MAX_CANDIDATES-1:0]                                word_s5;
  logic           [MAX_CANDIDATES-1:0]                                used_s5;
  gt_clu_word_t   [MAX_CANDIDATES-1:0]                                word_s6_q;
  logic           [MAX_CANDIDATES-1:0]                                used_s6_q;
  logic           [  CAND_COUNT_W-1:0]                                count_s6_q;

  // fine grain and output
  logic           [    NUM_TOWERS-1:0]                                fine_grain_q;
  gt_candidates_t                                                     cand_s6;
  gt_candidates_t                                                     cand_s7_q;

  // valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
      valid_s3_q <= 1'b0;
      valid_s4_q <= 1'b0;
      valid_s5_q <= 1'b0;
      valid_s6_q <= 1'b0;
      valid_s7_q <= 1'b0;
    end else begin
      valid_s1_q <= tpg_clu_et_valid;
      valid_s2_q <= valid_s1_q;
      valid_s3_q <= valid_s2_q;
      valid_s4_q <= valid_s3_q;
      valid_s5_q <= valid_s4_q;
      valid_s6_q <= valid_s5_q;
      valid_s7_q <= valid_s6_q;
    end
  end

  // Each copy is loaded as the crossing with the BC0 tag enters the stage
  // that uses it. The isolation fraction is kept as 256 minus the fraction.
  assign seed_load_s0   = tpg_clu_et_valid && tpg_clu_et.tag.bc0_tag;
  assign energy_load_s2 = valid_s2_q && tag_s2_q.bc0_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_thr_q <= SeedThrReset;
    end else if (seed_load_s0) begin
      seed_thr_q <= csr_clu_cfg.seed_thr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_q     <= ShiftReset;
      iso_scale_q <= IsoScaleFull - ISO_SCALE_W'(IsoFracReset);
    end else if (energy_load_s2) begin
      shift_q     <= csr_clu_cfg.shift;
      iso_scale_q <= IsoScaleFull - ISO_SCALE_W'(csr_clu_cfg.iso_frac);
    end
  end

  // input registers
  always_ff @(posedge clk) begin
    if (tpg_clu_et_valid) begin
      et_s1_q    <= tpg_clu_et.et;
      error_s1_q <= tpg_clu_et.tower_error;
      tag_s1_q   <= tpg_clu_et.tag;
    end
  end

  // Local maxima. One compare per pair of neighbours: the later tower must
  // beat the earlier one, and the earlier one is a seed only if it does not.
  always_comb begin
    for (int unsigned t = 0; t < NUM_TOWERS; t++) begin
      for (int unsigned d = 0; d < NUM_BEFORE; d++) begin
        beats_before_s1[t][d] = 1'b1;
        if (tower_at(t, before_row(d), before_col(d)) >= 0) begin
          beats_before_s1[t][d] = et_s1_q[t] > et_s1_q[tower_at(t, before_row(d), before_col(d))];
        end
      end
    end

    for (int unsigned t = 0; t < NUM_TOWERS; t++) begin
      local_max_s1[t] = &beats_before_s1[t];
      for (int unsigned d = 0; d < NUM_BEFORE; d++) begin
        if (tower_at(t, -before_row(d), -before_col(d)) >= 0) begin
          local_max_s1[t] &= !beats_before_s1[tower_at(t, -before_row(d), -before_col(d))][d];
        end
      end
    end
  end

  // saturation and errors over the in-tile 3 x 3
  always_comb begin
    for (int unsigned t = 0; t < NUM_TOWERS; t++) begin
      saturated_s1[t] = et_s1_q[t] == EtMax;
    end

    for (int unsigned t = 0; t < NUM_TOWERS; t++) begin
      saturated3_s1[t] = |(saturated_s1 & block_mask(t));
      error3_s1[t]     = |(error_s1_q & block_mask(t));
    end
  end

  // row sums and pairs
  always_comb begin
    for (int unsigned t = 0; t < NUM_TOWERS; t++) begin
      west_s1[t] = '0;
      east_s1[t] = '0;
      if (tower_at(t, 0, -1) >= 0) begin
        west_s1[t] = et_s1_q[tower_at(t, 0, -1)];
      end
      if (tower_at(t, 0, 1) >= 0) begin
        east_s1[t] = et_s1_q[tower_at(t, 0, 1)];
      end
      row_sum_s1[t] = ROW_SUM_W'(
          sum3(CLUSTER_SUM_W'(west_s1[t]), CLUSTER_SUM_W'(et_s1_q[t]), CLUSTER_SUM_W'(east_s1[t])));
    end

    for (int unsigned row = 0; row < NUM_ROWS; row++) begin
      for (int unsigned col = 0; col < NUM_PAIRS; col++) begin
        pair_s1[row][col] = PAIR_W'(et_s1_q[row*NUM_COLS+col]) +
            PAIR_W'(et_s1_q[row*NUM_COLS+col+1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1_q) begin
      local_max_s2_q  <= local_max_s1;
      saturated3_s2_q <= saturated3_s1;
      error3_s2_q     <= error3_s1;
      row_sum_s2_q    <= row_sum_s1;
      pair_s2_q       <= pair_s1;
      tag_s2_q        <= tag_s1_q;
      for (int unsigned t = 0; t < NUM_TOWERS; t++) begin
        above_thr_s2_q[t] <= et_s1_q[t] > seed_thr_q;
      end
    end
  end

  // seeds and their order within each row
  assign seed_s2 = local_max_s2_q & above_thr_s2_q;

  always_comb begin
    for (int unsigned row = 0; row < NUM_ROWS; row++) begin
      row_total_s2[row] = '0;
      for (int unsigned col = 0; col < NUM_COLS; col++) begin
        row_before_s2[row*NUM_COLS+col] = row_total_s2[row];
        row_total_s2[row] += ROW_COUNT_W'(seed_s2[row*NUM_COLS+col]);
      end
    end
  end

  // 3 x 3 sums from the row sums, 2 x 2 sums from the pairs
  always_comb begin
    for (int unsigned t = 0; t < NUM_TOWERS; t++) begin
      north_s2[t] = '0;
      south_s2[t] = '0;
      if (tower_at(t, -1, 0) >= 0) begin
        north_s2[t] = row_sum_s2_q[tower_at(t, -1, 0)];
      end
      if (tower_at(t, 1, 0) >= 0) begin
        south_s2[t] = row_sum_s2_q[tower_at(t, 1, 0)];
      end
      cluster_sum_s2[t] = sum3(CLUSTER_SUM_W'(north_s2[t]), CLUSTER_SUM_W'(row_sum_s2_q[t]),
                               CLUSTER_SUM_W'(south_s2[t]));
    end

    for (int unsigned row = 0; row < NUM_CORE_ROWS; row++) begin
      for (int unsigned col = 0; col < NUM_PAIRS; col++) begin
        quad_s2[row][col] = CORE_W'(pair_s2_q[row][col]) + CORE_W'(pair_s2_q[row+1][col]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2_q) begin
      seed_s3_q        <= seed_s2;
      saturated3_s3_q  <= saturated3_s2_q;
      error3_s3_q      <= error3_s2_q;
      cluster_sum_s3_q <= cluster_sum_s2;
      quad_s3_q        <= quad_s2;
      row_before_s3_q  <= row_before_s2;
      row_total_s3_q   <= row_total_s2;
      tag_s3_q         <= tag_s2_q;
    end
  end

  // energy, shifted and saturated
  always_comb begin
    for (int unsigned t = 0; t < NUM_TOWERS; t++) begin
      shifted_s3[t] = cluster_sum_s3_q[t] >> shift_q;
      if (saturated3_s3_q[t] || shifted_s3[t][CLUSTER_SUM_W-1:CAND_ENERGY_W] != '0) begin
        energy_s3[t] = EnergyMax;
      end else begin
        energy_s3[t] = shifted_s3[t][CAND_ENERGY_W-1:0];
      end
    end
  end

  // The compare 256 (E - core) < fraction x E is taken as
  // (256 - fraction) x E < 256 x core, which keeps a subtract out of the
  // multiply stage.
  always_comb begin
    for (int unsigned i = 0; i < NUM_INTERIOR; i++) begin
      for (int unsigned q = 0; q < NUM_QUADS; q++) begin
        core_quad_s3[i][q] =
            quad_s3_q[quad_row(interior_tower(i), q)][quad_col(interior_tower(i), q)];
      end
      core_s3[i] = largest_quad(core_quad_s3[i]);
      iso_product_s3[i] = ISO_PRODUCT_W'(iso_scale_q) *
          ISO_PRODUCT_W'(cluster_sum_s3_q[interior_tower(i)]);
    end
  end

  // positions by prefix count
  always_comb begin
    seed_count_s3 = '0;
    for (int unsigned row = 0; row < NUM_ROWS; row++) begin
      row_offset_s3[row] = seed_count_s3;
      seed_count_s3 += SEED_COUNT_W'(row_total_s3_q[row]);
    end

    for (int unsigned k = 0; k < MAX_CANDIDATES; k++) begin
      for (int unsigned t = 0; t < NUM_TOWERS; t++) begin
        select_s3[k][t] = seed_s3_q[t] &&
            row_offset_s3[t/NUM_COLS] + SEED_COUNT_W'(row_before_s3_q[t]) == SEED_COUNT_W'(k);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3_q) begin
      error3_s4_q      <= error3_s3_q;
      energy_s4_q      <= energy_s3;
      core_s4_q        <= core_s3;
      iso_product_s4_q <= iso_product_s3;
      select_s4_q      <= select_s3;
      // at most eight seeds, because no two touch
      count_s4_q       <= CAND_COUNT_W'(seed_count_s3);
      tag_s4_q         <= tag_s3_q;
    end
  end

  // tower words, edge towers never isolated
  always_comb begin
    for (int unsigned t = 0; t < NUM_TOWERS; t++) begin
      word_s4[t].tower    = TOWER_W'(t);
      word_s4[t].isolated = 1'b0;
      word_s4[t].error    = error3_s4_q[t];
      word_s4[t].energy   = energy_s4_q[t];
    end

    for (int unsigned i = 0; i < NUM_INTERIOR; i++) begin
      word_s4[interior_tower(i)].isolated = iso_product_s4_q[i] <
          ISO_PRODUCT_W'({core_s4_q[i], ISO_CORE_SHIFT'(0)});
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4_q) begin
      word_s5_q   <= word_s4;
      select_s5_q <= select_s4_q;
      count_s5_q  <= count_s4_q;
      tag_s5_q    <= tag_s4_q;
    end
  end

  // compaction, one AND-OR select per position
  always_comb begin
    for (int unsigned k = 0; k < MAX_CANDIDATES; k++) begin
      word_s5[k] = '0;
      for (int unsigned t = 0; t < NUM_TOWERS; t++) begin
        word_s5[k] |= select_s5_q[k][t] ? word_s5_q[t] : '0;
      end
      used_s5[k] = |select_s5_q[k];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5_q) begin
      word_s6_q  <= word_s5;
      used_s6_q  <= used_s5;
      count_s6_q <= count_s5_q;
      tag_s6_q   <= tag_s5_q;
    end
  end

  // Fine-grain bits of the same crossing. They come with the primitives,
  // five cycles after the energies, and are held for the last stage.
  always_ff @(posedge clk) begin
    if (tpg_clu_prim_valid) begin
      fine_grain_q <= tpg_clu_prim.fine_grain;
    end
  end

  always_comb begin
    cand_s6.tag   = tag_s6_q;
    cand_s6.count = count_s6_q;
    for (int unsigned k = 0; k < MAX_CANDIDATES; k++) begin
      cand_s6.cand[k].tower      = word_s6_q[k].tower;
      cand_s6.cand[k].fine_grain = used_s6_q[k] && fine_grain_q[word_s6_q[k].tower];
      cand_s6.cand[k].isolated   = word_s6_q[k].isolated;
      cand_s6.cand[k].error      = word_s6_q[k].error;
      cand_s6.cand[k].energy     = word_s6_q[k].energy;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s6_q) begin
      cand_s7_q <= cand_s6;
    end
  end

  assign clu_cand       = cand_s7_q;
  assign clu_cand_valid = valid_s7_q;

endmodule
