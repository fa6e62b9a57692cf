module gt_met
  import gt_pkg::*;
  import gt_met_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  gt_met_cfg_t  csr_met_cfg,
    input  gt_tower_et_t tpg_met_et,
    input  logic         tpg_met_et_valid,
    output gt_met_t      met_sums,
    output logic         met_sums_valid
);

  localparam logic [ET_W-1:0] EtMax = '1;

  // register reset values of MET_CFG and MET_COEF
  localparam logic EnableReset = gt_regs_pkg::MET_CFG_RESET[gt_regs_pkg::MET_CFG_ENABLE_LSB];
  localparam logic [ET_W-1:0] MinEtReset =
      gt_regs_pkg::MET_CFG_RESET[gt_regs_pkg::MET_CFG_MIN_LSB+:ET_W];
  localparam logic [MET_SHIFT_W-1:0] ShiftReset =
      gt_regs_pkg::MET_CFG_RESET[gt_regs_pkg::MET_CFG_SHIFT_LSB+:MET_SHIFT_W];
  localparam logic [MET_COEF_W-1:0] CoefXReset =
      gt_regs_pkg::MET_COEF_RESET[gt_regs_pkg::MET_COEF_CX_LSB+:MET_COEF_W];
  localparam logic [MET_COEF_W-1:0] CoefYReset =
      gt_regs_pkg::MET_COEF_RESET[gt_regs_pkg::MET_COEF_CY_LSB+:MET_COEF_W];

  // one bit per cycle of a crossing in the unit
  logic [NUM_STEPS-1:0] step_q;
  logic product_load;
  logic level1_load;
  logic level2_load;
  logic sum_load;

  // stage copies of the settings
  logic coef_load_s0;
  logic sum_cfg_load;
  logic [ET_W-1:0] min_et_q;
  logic [NUM_TOWERS-1:0][MET_COEF_W-1:0] coef_x_q;
  logic [NUM_TOWERS-1:0][MET_COEF_W-1:0] coef_y_q;
  logic enable_q;
  logic [MET_SHIFT_W-1:0] shift_q;

  // towers as they arrive
  logic [NUM_TOWERS-1:0][ET_W-1:0] et_s1_q;
  logic [NUM_TOWERS-1:0] error_s1_q;
  gt_xing_tag_t tag_s1_q;
  gt_xing_tag_t tag_late_q;

  // tower bits
  logic error_s1;
  logic saturated_x_s1;
  logic saturated_y_s1;
  logic error_q;
  logic saturated_x_q;
  logic saturated_y_q;

  // shared multipliers
  logic [NUM_MULT-1:0][ET_W-1:0] et_group;
  logic [NUM_MULT-1:0][MET_COEF_W-1:0] coef_x_group;
  logic [NUM_MULT-1:0][MET_COEF_W-1:0] coef_y_group;
  logic [NUM_MULT-1:0][MET_PRODUCT_W-1:0] product_x;
  logic [NUM_MULT-1:0][MET_PRODUCT_W-1:0] product_y;
  logic [NUM_MULT-1:0][MET_PRODUCT_W-1:0] product_x_q;
  logic [NUM_MULT-1:0][MET_PRODUCT_W-1:0] product_y_q;

  // group trees
  logic [NUM_MULT/2-1:0][LEVEL1_W-1:0] level1_x;
  logic [NUM_MULT/2-1:0][LEVEL1_W-1:0] level1_y;
  logic [NUM_MULT/2-1:0][LEVEL1_W-1:0] level1_x_q;
  logic [NUM_MULT/2-1:0][LEVEL1_W-1:0] level1_y_q;
  logic [NUM_MULT/4-1:0][LEVEL2_W-1:0] level2_x;
  logic [NUM_MULT/4-1:0][LEVEL2_W-1:0] level2_y;
  logic [NUM_MULT/4-1:0][LEVEL2_W-1:0] level2_x_q;
  logic [NUM_MULT/4-1:0][LEVEL2_W-1:0] level2_y_q;

  // crossing sums
  logic [MET_FULL_W-1:0] round;
  logic [MET_FULL_W-1:0] sum_x_base;
  logic [MET_FULL_W-1:0] sum_y_base;
  logic [MET_FULL_W-1:0] sum_x_q;
  logic [MET_FULL_W-1:0] sum_y_q;

  // shift and clamp
  logic [MET_FULL_W-1:0] shifted_x;
  logic [MET_FULL_W-1:0] shifted_y;
  logic clamp_x;
  logic clamp_y;
  gt_met_t sums;
  gt_met_t sums_q;

  // crossing steps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
    end else begin
      step_q <= {step_q[NUM_STEPS-2:0], tpg_met_et_valid};
    end
  end

  assign product_load = |step_q[STEP_PRODUCT+:NUM_GROUPS];
  assign level1_load  = |step_q[STEP_LEVEL1+:NUM_GROUPS];
  assign level2_load  = |step_q[STEP_LEVEL2+:NUM_GROUPS];
  assign sum_load     = |step_q[STEP_SUM+:NUM_GROUPS];

  // Each copy is loaded as the crossing with the BC0 tag enters the step
  // that first uses it. The shift and enable copies serve the rounding add
  // and the final shift, three and seven steps after the products.
  assign coef_load_s0 = tpg_met_et_valid && tpg_met_et.tag.bc0_tag;
  assign sum_cfg_load = step_q[STEP_SUM-1] && tag_s1_q.bc0_tag;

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
      enable_q <= EnableReset;
      shift_q  <= ShiftReset;
    end else if (sum_cfg_load) begin
      enable_q <= csr_met_cfg.enable;
      shift_q  <= csr_met_cfg.shift;
    end
  end

  // input registers, held for the four product steps
  always_ff @(posedge clk) begin
    if (tpg_met_et_valid) begin
      et_s1_q    <= tpg_met_et.et;
      error_s1_q <= tpg_met_et.tower_error;
      tag_s1_q   <= tpg_met_et.tag;
    end
  end

  always_ff @(posedge clk) begin
    if (step_q[STEP_SUM]) begin
      tag_late_q <= tag_s1_q;
    end
  end

  // error and saturation over every tower at once
  always_comb begin
    error_s1       = 1'b0;
    saturated_x_s1 = 1'b0;
    saturated_y_s1 = 1'b0;
    for (int unsigned t = 0; t < NUM_TOWERS; t++) begin
      error_s1 |= error_s1_q[t] && (coef_x_q[t] != '0 || coef_y_q[t] != '0);
      saturated_x_s1 |= et_s1_q[t] > min_et_q && et_s1_q[t] == EtMax && coef_x_q[t] != '0;
      saturated_y_s1 |= et_s1_q[t] > min_et_q && et_s1_q[t] == EtMax && coef_y_q[t] != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (step_q[STEP_PRODUCT]) begin
      error_q       <= error_s1;
      saturated_x_q <= saturated_x_s1;
      saturated_y_q <= saturated_y_s1;
    end
  end

  // One group of eight towers per step, selected by the step bit. The
  // threshold compare runs beside the multiply and only gates its result.
  always_comb begin
    et_group     = '0;
    coef_x_group = '0;
    coef_y_group = '0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      for (int unsigned j = 0; j < NUM_MULT; j++) begin
        if (step_q[STEP_PRODUCT+g]) begin
          et_group[j] |= et_s1_q[g*NUM_MULT+j];
          coef_x_group[j] |= coef_x_q[g*NUM_MULT+j];
          coef_y_group[j] |= coef_y_q[g*NUM_MULT+j];
        end
      end
    end

    for (int unsigned j = 0; j < NUM_MULT; j++) begin
      product_x[j] = '0;
      product_y[j] = '0;
      if (et_group[j] > min_et_q) begin
        product_x[j] = MET_PRODUCT_W'(signed'(coef_x_group[j])) *
            MET_PRODUCT_W'(signed'({1'b0, et_group[j]}));
        product_y[j] = MET_PRODUCT_W'(signed'(coef_y_group[j])) *
            MET_PRODUCT_W'(signed'({1'b0, et_group[j]}));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (product_load) begin
      product_x_q <= product_x;
      product_y_q <= product_y;
    end
  end

  // group trees, packed elements cast back to signed
  always_comb begin
    for (int unsigned i = 0; i < NUM_MULT / 2; i++) begin
      level1_x[i] = LEVEL1_W'(signed'(product_x_q[2*i])) + LEVEL1_W'(signed'(product_x_q[2*i+1]));
      level1_y[i] = LEVEL1_W'(signed'(product_y_q[2*i])) + LEVEL1_W'(signed'(product_y_q[2*i+1]));
    end
  end

  always_ff @(posedge clk) begin
    if (level1_load) begin
      level1_x_q <= level1_x;
      level1_y_q <= level1_y;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NUM_MULT / 4; i++) begin
      level2_x[i] = LEVEL2_W'(signed'(level1_x_q[2*i])) + LEVEL2_W'(signed'(level1_x_q[2*i+1]));
      level2_y[i] = LEVEL2_W'(signed'(level1_y_q[2*i])) + LEVEL2_W'(signed'(level1_y_q[2*i+1]));
    end
  end

  always_ff @(posedge clk) begin
    if (level2_load) begin
      level2_x_q <= level2_x;
      level2_y_q <= level2_y;
    end
  end

  // Crossing sums, the two halves of a group added in one three-input add.
  // The first group adds half a step, for rounding to nearest, in place of
  // the sum so far.
  assign round = (MET_FULL_W'(1) << shift_q) >> 1;
  assign sum_x_base = step_q[STEP_SUM] ? round : sum_x_q;
  assign sum_y_base = step_q[STEP_SUM] ? round : sum_y_q;

  always_ff @(posedge clk) begin
    if (sum_load) begin
      sum_x_q <= sum_x_base + MET_FULL_W'(signed'(level2_x_q[0])) +
          MET_FULL_W'(signed'(level2_x_q[1]));
      sum_y_q <= sum_y_base + MET_FULL_W'(signed'(level2_y_q[0])) +
          MET_FULL_W'(signed'(level2_y_q[1]));
    end
  end

  // arithmetic shift and clamp to 24 bits
  assign shifted_x = MET_FULL_W'(signed'(sum_x_q) >>> shift_q);
  assign shifted_y = MET_FULL_W'(signed'(sum_y_q) >>> shift_q);
  assign clamp_x = shifted_x[MET_FULL_W-1:MET_SUM_W-1] != '0 &&
      shifted_x[MET_FULL_W-1:MET_SUM_W-1] != '1;
  assign clamp_y = shifted_y[MET_FULL_W-1:MET_SUM_W-1] != '0 &&
      shifted_y[MET_FULL_W-1:MET_SUM_W-1] != '1;

  always_comb begin
    sums = '0;
    sums.tag = tag_late_q;
    if (enable_q) begin
      sums.sums.enable = 1'b1;
      sums.sums.error = error_q;
      sums.sums.saturated_x = saturated_x_q || clamp_x;
      sums.sums.saturated_y = saturated_y_q || clamp_y;
      sums.sums.ex = clamp_x ? clamp_value(shifted_x[MET_FULL_W-1]) : shifted_x[MET_SUM_W-1:0];
      sums.sums.ey = clamp_y ? clamp_value(shifted_y[MET_FULL_W-1]) : shifted_y[MET_SUM_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (step_q[STEP_OUT-1]) begin
      sums_q <= sums;
    end
  end

  assign met_sums       = sums_q;
  assign met_sums_valid = step_q[STEP_OUT];

endmodule
