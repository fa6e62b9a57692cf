module gt_tpg_engine
  import gt_pkg::*;
  import gt_tpg_pkg::*;
#(
    parameter int unsigned ENGINE = 0
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    // one-hot slot of the sweep, zero when idle
    input  logic          [SLOTS_PER_ENGINE-1:0]                    sweep_engine_slot_s1,
    input  gt_tpg_strip_t [      NUM_STRIPS-1:0]                    hold_engine_strip_s1,
    // strip map of the engine's slots, loaded as the tagged crossing enters the sweep
    input  logic                                                    ctl_engine_load_map,
    input  logic          [SLOTS_PER_ENGINE-1:0][STRIP_INDEX_W-1:0] csr_engine_map,
    // stage copies of the settings
    input  logic          [        NUM_TAPS-1:0][        TAP_W-1:0] cfg_engine_taps_s2,
    input  logic          [         SHIFT_W-1:0]                    cfg_engine_shift_s5,
    // peaks of the engine's slots, slot i in entry i after the last slot
    output gt_tpg_peak_t  [SLOTS_PER_ENGINE-1:0]                    engine_tower_peak_s6
);

  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  logic valid_s4;
  logic valid_s5;

  logic [SLOTS_PER_ENGINE-1:0][STRIP_INDEX_W-1:0] map_ring_q;
  logic [STRIP_INDEX_W-1:0] map_index_s1;
  gt_tpg_strip_t strip_s1;
  gt_tpg_strip_t strip_s2;

  gt_tpg_raw_history_t raw_head_s2;
  gt_tpg_raw_history_t raw_next_s2;
  logic error_s2;
  logic error_s3;
  logic error_s4;
  logic error_s5;

  logic [NUM_TAPS-1:0][STRIP_W-1:0] operand_s2;
  logic [NUM_TAPS-1:0][TAP_PART_LOW_W-1:0] part_low_s2;
  logic [NUM_TAPS-1:0][TAP_PART_HIGH_W-1:0] part_high_s2;
  logic [NUM_TAPS-1:0][TAP_PART_LOW_W-1:0] part_low_s3;
  logic [NUM_TAPS-1:0][TAP_PART_HIGH_W-1:0] part_high_s3;
  logic [NUM_TAPS/2-1:0][PAIR_W-1:0] pair_s3;
  logic [NUM_TAPS/2-1:0][PAIR_W-1:0] pair_s4;
  logic signed [FIR_SUM_W-1:0] total_s4;
  logic signed [FIR_SUM_W-1:0] total_s5;

  logic signed [FIR_SUM_W-1:0] scaled_s5;
  logic [FILT_W-1:0] filt_s5;
  gt_tpg_filt_history_t filt_head_s5;
  gt_tpg_filt_history_t filt_next_s5;
  gt_tpg_peak_t peak_s5;

  // slot valid pipeline
  assign valid_s1 = |sweep_engine_slot_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
    end
  end

  // The map copy rotates once per swept slot, so its head is the index of
  // the slot in the sweep and the select starts from a register. A sweep
  // always runs all eight slots, which brings the ring back to slot 0 for
  // the next crossing and for a load.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < SLOTS_PER_ENGINE; i++) begin
        map_ring_q[i] <= STRIP_INDEX_W'(SLOTS_PER_ENGINE * ENGINE + i);
      end
    end else if (ctl_engine_load_map) begin
      map_ring_q <= csr_engine_map;
    end else if (valid_s1) begin
      map_ring_q <= {map_ring_q[0], map_ring_q[SLOTS_PER_ENGINE-1:1]};
    end
  end

  assign map_index_s1 = map_ring_q[0];

  // strip select
  always_comb begin
    strip_s1 = '0;
    if (map_index_s1 < STRIP_INDEX_W'(NUM_STRIPS)) begin
      strip_s1 = hold_engine_strip_s1[map_index_s1];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      strip_s2 <= strip_s1;
    end
  end

  // raw history and flag hold
  gt_tpg_history #(
      .WIDTH($bits(gt_tpg_raw_history_t)),
      .DEPTH(SLOTS_PER_ENGINE)
  ) u_raw_history (
      .clk                 (clk),
      .rst_n               (rst_n),
      .engine_history_shift(valid_s2),
      .engine_history_next (raw_next_s2),
      .history_engine_head (raw_head_s2)
  );

  assign error_s2 = strip_s2.flag || (raw_head_s2.error_count != '0);

  always_comb begin
    raw_next_s2.sample = {raw_head_s2.sample[RAW_HISTORY-2:0], strip_s2.sample};
    if (strip_s2.flag) begin
      raw_next_s2.error_count = ERROR_COUNT_W'(ERROR_HOLD_XINGS - 1);
    end else if (raw_head_s2.error_count != '0) begin
      raw_next_s2.error_count = raw_head_s2.error_count - 1'b1;
    end else begin
      raw_next_s2.error_count = '0;
    end
  end

  // Each tap product is formed as two partial products, the unsigned low
  // bits and the signed high bits of the tap, and the pair stage adds them.
  assign operand_s2 = {raw_head_s2.sample, strip_s2.sample};

  always_comb begin
    for (int i = 0; i < NUM_TAPS; i++) begin
      part_low_s2[i] = TAP_PART_LOW_W'(operand_s2[i]) *
          TAP_PART_LOW_W'(cfg_engine_taps_s2[i][TAP_LOW_W-1:0]);
      part_high_s2[i] = TAP_PART_HIGH_W'(signed'({1'b0, operand_s2[i]})) *
          TAP_PART_HIGH_W'(signed'(cfg_engine_taps_s2[i][TAP_W-1:TAP_LOW_W]));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      part_low_s3  <= part_low_s2;
      part_high_s3 <= part_high_s2;
      error_s3     <= error_s2;
    end
  end

  // tap pairs
  always_comb begin
    for (int i = 0; i < NUM_TAPS / 2; i++) begin
      pair_s3[i] = PAIR_W'(part_low_s3[2*i]) + PAIR_W'(part_low_s3[2*i+1]) +
          (PAIR_W'(signed'(part_high_s3[2*i])) << TAP_LOW_W) +
          (PAIR_W'(signed'(part_high_s3[2*i+1])) << TAP_LOW_W);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      pair_s4  <= pair_s3;
      error_s4 <= error_s3;
    end
  end

  // packed elements select unsigned, so every operand is cast back to signed
  assign total_s4 = FIR_SUM_W'(signed'(pair_s4[0])) + FIR_SUM_W'(signed'(pair_s4[1])) +
      FIR_SUM_W'(signed'(pair_s4[2]));

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      total_s5 <= total_s4;
      error_s5 <= error_s4;
    end
  end

  // scale and clamp
  assign scaled_s5 = total_s5 >>> cfg_engine_shift_s5;

  always_comb begin
    if (scaled_s5[FIR_SUM_W-1]) begin
      filt_s5 = '0;
    end else if (|scaled_s5[FIR_SUM_W-2:FILT_W]) begin
      filt_s5 = '1;
    end else begin
      filt_s5 = scaled_s5[FILT_W-1:0];
    end
  end

  // peak finder
  gt_tpg_history #(
      .WIDTH($bits(gt_tpg_filt_history_t)),
      .DEPTH(SLOTS_PER_ENGINE)
  ) u_filt_history (
      .clk                 (clk),
      .rst_n               (rst_n),
      .engine_history_shift(valid_s5),
      .engine_history_next (filt_next_s5),
      .history_engine_head (filt_head_s5)
  );

  assign filt_next_s5.older = filt_head_s5.last;
  assign filt_next_s5.last  = filt_s5;

  always_comb begin
    peak_s5.error = error_s5;
    peak_s5.peak  = '0;
    if (filt_head_s5.last > filt_head_s5.older && filt_head_s5.last >= filt_s5) begin
      peak_s5.peak = filt_head_s5.last;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      engine_tower_peak_s6 <= {peak_s5, engine_tower_peak_s6[SLOTS_PER_ENGINE-1:1]};
    end
  end

endmodule
