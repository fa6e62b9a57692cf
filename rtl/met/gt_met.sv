module gt_met
  import gt_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  gt_met_cfg_t  csr_met_cfg,
    input  gt_tower_et_t tpg_met_et,
    input  logic         tpg_met_et_valid,
    output gt_met_t      met_sums,
    output logic         met_sums_valid
);

  localparam int unsigned NumLevels = $clog2(NUM_TOWERS);
  localparam int unsigned Level1W = MET_PRODUCT_W + 1;
  localparam int unsigned Level2W = MET_PRODUCT_W + 2;
  localparam int unsigned Level3W = MET_PRODUCT_W + 3;
  localparam int unsigned Level4W = MET_PRODUCT_W + 4;
  localparam logic [ET_W-1:0] EtMax = '1;

  // register reset values of MET_CFG and MET_COEF
  localparam logic MetEnableReset = gt_regs_pkg::MET_CFG_RESET[gt_regs_pkg::MET_CFG_ENABLE_LSB];
  localparam logic [ET_W-1:0] MinEtReset =
      gt_regs_pkg::MET_CFG_RESET[gt_regs_pkg::MET_CFG_MIN_LSB+:ET_W];
  localparam logic [MET_SHIFT_W-1:0] ShiftReset =
      gt_regs_pkg::MET_CFG_RESET[gt_regs_pkg::MET_CFG_SHIFT_LSB+:MET_SHIFT_W];
  localparam logic [MET_COEF_W-1:0] CoefXReset =
      gt_regs_pkg::MET_COEF_RESET[gt_regs_pkg::MET_COEF_CX_LSB+:MET_COEF_W];
  localparam logic [MET_COEF_W-1:0] CoefYReset =
      gt_regs_pkg::MET_COEF_RESET[gt_regs_pkg::MET_COEF_CY_LSB+:MET_COEF_W];

  logic [NumLevels+2:0] valid_q;

  gt_xing_tag_t tag_s1_q;
  gt_xing_tag_t tag_s2_q;
  gt_xing_tag_t tag_s3_q;
  gt_xing_tag_t tag_s4_q;
  gt_xing_tag_t tag_s5_q;
  gt_xing_tag_t tag_s6_q;
  gt_xing_tag_t tag_s7_q;

  // stage copies of the settings
  logic coef_load_s0;
  logic sum_load_s1;
  logic [ET_W-1:0] min_et_q;
  logic [NUM_TOWERS-1:0][MET_COEF_W-1:0] coef_x_q;
  logic [NUM_TOWERS-1:0][MET_COEF_W-1:0] coef_y_q;
  logic enable_q;
  logic [MET_SHIFT_W-1:0] shift_q;

  // towers as they arrive
  logic [NUM_TOWERS-1:0][ET_W-1:0] et_s1_q;
  logic [NUM_TOWERS-1:0] error_s1_q;

  // products and tower bits
  logic [NUM_TOWERS-1:0] take_s1;
  logic [NUM_TOWERS-1:0][MET_PRODUCT_W-1:0] product_x_s1;
  logic [NUM_TOWERS-1:0][MET_PRODUCT_W-1:0] product_y_s1;
  logic [NUM_TOWERS-1:0][MET_PRODUCT_W-1:0] product_x_s2_q;
  logic [NUM_TOWERS-1:0][MET_PRODUCT_W-1:0] product_y_s2_q;
  logic error_s1;
  logic saturated_x_s1;
  logic saturated_y_s1;
  logic error_s2_q;
  logic saturated_x_s2_q;
  logic saturated_y_s2_q;

  // adder trees
  logic [NUM_TOWERS/2-1:0][Level1W-1:0] level1_x_s2;
  logic [NUM_TOWERS/2-1:0][Level1W-1:0] level1_y_s2;
  logic [NUM_TOWERS/2-1:0][Level1W-1:0] level1_x_s3_q;
  logic [NUM_TOWERS/2-1:0][Level1W-1:0] level1_y_s3_q;
  logic [NUM_TOWERS/4-1:0][Level2W-1:0] level2_x_s3;
  logic [NUM_TOWERS/4-1:0][Level2W-1:0] level2_y_s3;
  logic [NUM_TOWERS/4-1:0][Level2W-1:0] level2_x_s4_q;
  logic [NUM_TOWERS/4-1:0][Level2W-1:0] level2_y_s4_q;
  logic [NUM_TOWERS/8-1:0][Level3W-1:0] level3_x_s4;
  logic [NUM_TOWERS/8-1:0][Level3W-1:0] level3_y_s4;
  logic [NUM_TOWERS/8-1:0][Level3W-1:0] level3_x_s5_q;
  logic [NUM_TOWERS/8-1:0][Level3W-1:0] level3_y_s5_q;
  logic [NUM_TOWERS/16-1:0][Level4W-1:0] level4_x_s5;
  logic [NUM_TOWERS/16-1:0][Level4W-1:0] level4_y_s5;
  logic [NUM_TOWERS/16-1:0][Level4W-1:0] level4_x_s6_q;
  logic [NUM_TOWERS/16-1:0][Level4W-1:0] level4_y_s6_q;
  logic [MET_FULL_W-1:0] round_s6;
  logic [MET_FULL_W-1:0] full_x_s6;
  logic [MET_FULL_W-1:0] full_y_s6;
  logic [MET_FULL_W-1:0] full_x_s7_q;
  logic [MET_FULL_W-1:0] full_y_s7_q;

  // tower bits carried beside the trees
  logic [4:0] error_q;
  logic [4:0] saturated_x_q;
  logic [4:0] saturated_y_q;

  // shift and clamp
  logic [MET_FULL_W-1:0] shifted_x_s7;
  logic [MET_FULL_W-1:0] shifted_y_s7;
  logic clamp_x_s7;
  logic clamp_y_s7;
  gt_met_t sums_s7;
  gt_met_t sums_s8_q;

  // valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[NumLevels+1:0], tpg_met_et_valid};
    end
  end

  // Each copy is loaded as the crossing with the BC0 tag enters the stage
  // that uses it. The shift and enable copies serve stages 6 and 7 and are
  // loaded at stage 2, which the crossing ahead has left by then.
  assign coef_load_s0 = tpg_met_et_valid && tpg_met_et.tag.bc0_tag;
  assign sum_load_s1  = valid_q[0] && tag_s1_q.bc0_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_et_q <= MinEtReset;
      coef_x_q <= {NUM_TOWERS{CoefXReset}};
      coef_y_q <= {NUM_TOWERS{CoefYReset}};
    end else if (coef_load_s0) begin
      min_et_q <= csr_met_cfg.min_et;
      coef_x_q <= csr_met_cfg.coef_x;
      coef_y_q <= csr_met_cfg.coef_y;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= MetEnableReset;
      shift_q  <= ShiftReset;
    end else if (sum_load_s1) begin
      enable_q <= csr_met_cfg.enable;
      shift_q  <= csr_met_cfg.shift;
    end
  end

  // input registers
  always_ff @(posedge clk) begin
    if (tpg_met_et_valid) begin
      et_s1_q    <= tpg_met_et.et;
      error_s1_q <= tpg_met_et.tower_error;
      tag_s1_q   <= tpg_met_et.tag;
    end
  end

  // Products of the towers that take part. The threshold compare runs
  // beside the multiply and only gates its result.
  always_comb begin
    error_s1       = 1'b0;
    saturated_x_s1 = 1'b0;
    saturated_y_s1 = 1'b0;
    for (int unsigned t = 0; t < NUM_TOWERS; t++) begin
      take_s1[t] = et_s1_q[t] > min_et_q;
      product_x_s1[t] = '0;
      product_y_s1[t] = '0;
      if (take_s1[t]) begin
        product_x_s1[t] = MET_PRODUCT_W'(signed'(coef_x_q[t])) *
            MET_PRODUCT_W'(signed'({1'b0, et_s1_q[t]}));
        product_y_s1[t] = MET_PRODUCT_W'(signed'(coef_y_q[t])) *
            MET_PRODUCT_W'(signed'({1'b0, et_s1_q[t]}));
      end
      error_s1 |= error_s1_q[t] && (coef_x_q[t] != '0 || coef_y_q[t] != '0);
      saturated_x_s1 |= take_s1[t] && et_s1_q[t] == EtMax && coef_x_q[t] != '0;
      saturated_y_s1 |= take_s1[t] && et_s1_q[t] == EtMax && coef_y_q[t] != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      product_x_s2_q   <= product_x_s1;
      product_y_s2_q   <= product_y_s1;
      error_s2_q       <= error_s1;
      saturated_x_s2_q <= saturated_x_s1;
      saturated_y_s2_q <= saturated_y_s1;
      tag_s2_q         <= tag_s1_q;
    end
  end

  // packed elements select unsigned, so every operand is cast back to signed
  always_comb begin
    for (int unsigned i = 0; i < NUM_TOWERS / 2; i++) begin
      level1_x_s2[i] = Level1W'(signed'(product_x_s2_q[2*i])) +
          Level1W'(signed'(product_x_s2_q[2*i+1]));
      level1_y_s2[i] = Level1W'(signed'(product_y_s2_q[2*i])) +
          Level1W'(signed'(product_y_s2_q[2*i+1]));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      level1_x_s3_q <= level1_x_s2;
      level1_y_s3_q <= level1_y_s2;
      tag_s3_q      <= tag_s2_q;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NUM_TOWERS / 4; i++) begin
      level2_x_s3[i] = Level2W'(signed'(level1_x_s3_q[2*i])) +
          Level2W'(signed'(level1_x_s3_q[2*i+1]));
      level2_y_s3[i] = Level2W'(signed'(level1_y_s3_q[2*i])) +
          Level2W'(signed'(level1_y_s3_q[2*i+1]));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      level2_x_s4_q <= level2_x_s3;
      level2_y_s4_q <= level2_y_s3;
      tag_s4_q      <= tag_s3_q;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NUM_TOWERS / 8; i++) begin
      level3_x_s4[i] = Level3W'(signed'(level2_x_s4_q[2*i])) +
          Level3W'(signed'(level2_x_s4_q[2*i+1]));
      level3_y_s4[i] = Level3W'(signed'(level2_y_s4_q[2*i])) +
          Level3W'(signed'(level2_y_s4_q[2*i+1]));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      level3_x_s5_q <= level3_x_s4;
      level3_y_s5_q <= level3_y_s4;
      tag_s5_q      <= tag_s4_q;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NUM_TOWERS / 16; i++) begin
      level4_x_s5[i] = Level4W'(signed'(level3_x_s5_q[2*i])) +
          Level4W'(signed'(level3_x_s5_q[2*i+1]));
      level4_y_s5[i] = Level4W'(signed'(level3_y_s5_q[2*i])) +
          Level4W'(signed'(level3_y_s5_q[2*i+1]));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      level4_x_s6_q <= level4_x_s5;
      level4_y_s6_q <= level4_y_s5;
      tag_s6_q      <= tag_s5_q;
    end
  end

  // last add with half a step for rounding to nearest
  assign round_s6 = (MET_FULL_W'(1) << shift_q) >> 1;

  always_comb begin
    full_x_s6 = MET_FULL_W'(signed'(level4_x_s6_q[0])) + MET_FULL_W'(signed'(level4_x_s6_q[1])) +
        round_s6;
    full_y_s6 = MET_FULL_W'(signed'(level4_y_s6_q[0])) + MET_FULL_W'(signed'(level4_y_s6_q[1])) +
        round_s6;
  end

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      full_x_s7_q <= full_x_s6;
      full_y_s7_q <= full_y_s6;
      tag_s7_q    <= tag_s6_q;
    end
  end

  // tower bits wait for the sums
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      error_q[0]       <= error_s2_q;
      saturated_x_q[0] <= saturated_x_s2_q;
      saturated_y_q[0] <= saturated_y_s2_q;
    end
  end

  for (genvar k = 1; k < 5; k++) begin : g_bits
    always_ff @(posedge clk) begin
      if (valid_q[k+1]) begin
        error_q[k]       <= error_q[k-1];
        saturated_x_q[k] <= saturated_x_q[k-1];
        saturated_y_q[k] <= saturated_y_q[k-1];
      end
    end
  end

  // arithmetic shift and clamp to 24 bits
  assign shifted_x_s7 = MET_FULL_W'(signed'(full_x_s7_q) >>> shift_q);
  assign shifted_y_s7 = MET_FULL_W'(signed'(full_y_s7_q) >>> shift_q);
  assign clamp_x_s7 = shifted_x_s7[MET_FULL_W-1:MET_SUM_W-1] != '0 &&
      shifted_x_s7[MET_FULL_W-1:MET_SUM_W-1] != '1;
  assign clamp_y_s7 = shifted_y_s7[MET_FULL_W-1:MET_SUM_W-1] != '0 &&
      shifted_y_s7[MET_FULL_W-1:MET_SUM_W-1] != '1;

  always_comb begin
    sums_s7 = '0;
    sums_s7.tag = tag_s7_q;
    if (enable_q) begin
      sums_s7.sums.enable = 1'b1;
      sums_s7.sums.error = error_q[4];
      sums_s7.sums.saturated_x = saturated_x_q[4] || clamp_x_s7;
      sums_s7.sums.saturated_y = saturated_y_q[4] || clamp_y_s7;
      sums_s7.sums.ex = shifted_x_s7[MET_SUM_W-1:0];
      sums_s7.sums.ey = shifted_y_s7[MET_SUM_W-1:0];
      if (clamp_x_s7) begin
        sums_s7.sums.ex = {
          shifted_x_s7[MET_FULL_W-1], {(MET_SUM_W - 1) {~shifted_x_s7[MET_FULL_W-1]}}
        };
      end
      if (clamp_y_s7) begin
        sums_s7.sums.ey = {
          shifted_y_s7[MET_FULL_W-1], {(MET_SUM_W - 1) {~shifted_y_s7[MET_FULL_W-1]}}
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      sums_s8_q <= sums_s7;
    end
  end

  assign met_sums       = sums_s8_q;
  assign met_sums_valid = valid_q[7];

endmodule
