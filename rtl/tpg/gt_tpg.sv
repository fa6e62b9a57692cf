module gt_tpg
  import gt_pkg::*;
  import gt_tpg_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  gt_tpg_cfg_t  csr_tpg_cfg,
    input  gt_aligned_t  bxa_tpg_aligned,
    input  logic         bxa_tpg_valid,
    // linear tower energies and error bits
    output gt_tower_et_t tpg_et,
    output logic         tpg_et_valid,
    // compressed primitives
    output gt_prim_t     tpg_prim,
    output logic         tpg_prim_valid
);

  gt_tpg_strip_t [NUM_STRIPS-1:0] strip_s0;
  gt_tpg_strip_t [NUM_STRIPS-1:0] hold_strip_s1;
  gt_xing_tag_t tag_s0;
  gt_xing_tag_t hold_tag_s1;
  logic accept_s0;
  logic load_map_s0;
  logic load_taps_s1;
  logic load_shift_s4;
  logic load_tower_s6;

  logic [SLOTS_PER_ENGINE-1:0] sweep_slot_s1;
  gt_tpg_slot_ctl_t ctl_s1;
  gt_tpg_slot_ctl_t ctl_s2;
  gt_tpg_slot_ctl_t ctl_s3;
  gt_tpg_slot_ctl_t ctl_s4;
  logic slot_valid_s5;
  logic slot_first_s5;
  logic slot_last_s5;
  gt_xing_tag_t tag_s6;
  logic tower_load_s6;
  logic valid_s7;
  logic valid_s8;
  logic valid_s9;
  logic valid_s10;
  logic valid_s11;
  logic valid_s12;
  gt_xing_tag_t tag_s7;
  gt_xing_tag_t tag_s12;
  logic [NUM_TOWERS-1:0] error_s12;
  logic [NUM_TOWERS-1:0] fine_grain_s12;

  logic [NUM_TAPS-1:0][TAP_W-1:0] cfg_taps;
  logic [SHIFT_W-1:0] cfg_shift;
  gt_tpg_fg_cfg_t cfg_fg_settings;
  gt_segment_t [NUM_SEGMENTS-1:0] cfg_segment;

  gt_tpg_peak_t [NUM_ENGINES-1:0][SLOTS_PER_ENGINE-1:0] engine_peak_s6;
  logic [NUM_TOWERS-1:0][ET_W-1:0] tower_et_s7;
  logic [NUM_TOWERS-1:0] tower_error_s7;
  gt_tpg_fg_pairs_t [NUM_TOWERS-1:0] tower_fg_pairs_s7;
  logic [NUM_TOWERS-1:0] fine_grain_s10;
  logic [NUM_TOWERS-1:0][CET_W-1:0] cet_s12;

  // raw strips with their link flags
  always_comb begin
    for (int r = 0; r < NUM_STRIPS; r++) begin
      strip_s0[r].flag   = bxa_tpg_aligned.link_flag[r/STRIPS_PER_LINK];
      strip_s0[r].sample = bxa_tpg_aligned.strips[r/STRIPS_PER_LINK][r%STRIPS_PER_LINK];
    end
  end

  assign tag_s0.bc0_tag = bxa_tpg_aligned.bc0_tag;
  assign tag_s0.bunch = bxa_tpg_aligned.bunch;
  assign tag_s0.xing = bxa_tpg_aligned.xing;

  // A crossing is taken only between sweeps. Alignment never sends two within
  // 8 cycles, and dropping one keeps every history rotating in whole sweeps.
  assign accept_s0 = bxa_tpg_valid && (sweep_slot_s1 == '0 || sweep_slot_s1[SLOTS_PER_ENGINE-1]);

  // crossing hold for the sweep
  always_ff @(posedge clk) begin
    if (accept_s0) begin
      hold_strip_s1 <= strip_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_tag_s1 <= '0;
    end else if (accept_s0) begin
      hold_tag_s1 <= tag_s0;
    end
  end

  // sweep, one slot per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_slot_s1 <= '0;
    end else if (accept_s0) begin
      sweep_slot_s1 <= SLOTS_PER_ENGINE'(1);
    end else begin
      sweep_slot_s1 <= sweep_slot_s1 << 1;
    end
  end

  // slot control beside the engine pipelines
  assign ctl_s1.valid = |sweep_slot_s1;
  assign ctl_s1.first = sweep_slot_s1[0];
  assign ctl_s1.last = sweep_slot_s1[SLOTS_PER_ENGINE-1];
  assign ctl_s1.bc0_tag = hold_tag_s1.bc0_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_s2 <= '0;
      ctl_s3 <= '0;
      ctl_s4 <= '0;
      slot_valid_s5 <= 1'b0;
      slot_first_s5 <= 1'b0;
      slot_last_s5 <= 1'b0;
      tower_load_s6 <= 1'b0;
    end else begin
      ctl_s2 <= ctl_s1;
      ctl_s3 <= ctl_s2;
      ctl_s4 <= ctl_s3;
      slot_valid_s5 <= ctl_s4.valid;
      slot_first_s5 <= ctl_s4.first;
      slot_last_s5 <= ctl_s4.last;
      tower_load_s6 <= slot_valid_s5 && slot_last_s5;
    end
  end

  // The hold is reloaded 8 cycles after the sweep starts, so the tag is
  // copied when the first slot reaches the peak finder.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_s6 <= '0;
    end else if (slot_valid_s5 && slot_first_s5) begin
      tag_s6 <= hold_tag_s1;
    end
  end

  // stage copies of the settings, the strip map in the engines
  assign load_map_s0   = accept_s0 && tag_s0.bc0_tag;
  assign load_taps_s1  = ctl_s1.valid && ctl_s1.first && ctl_s1.bc0_tag;
  assign load_shift_s4 = ctl_s4.valid && ctl_s4.first && ctl_s4.bc0_tag;
  assign load_tower_s6 = tower_load_s6 && tag_s6.bc0_tag;

  gt_tpg_cfg u_cfg (
      .clk                 (clk),
      .rst_n               (rst_n),
      .csr_tpg_cfg         (csr_tpg_cfg),
      .ctl_cfg_load_taps   (load_taps_s1),
      .ctl_cfg_load_shift  (load_shift_s4),
      .ctl_cfg_load_tower  (load_tower_s6),
      .cfg_engine_taps     (cfg_taps),
      .cfg_engine_shift    (cfg_shift),
      .cfg_fg_settings     (cfg_fg_settings),
      .cfg_compress_segment(cfg_segment)
  );

  // filter engines
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    gt_tpg_engine #(
        .ENGINE(e)
    ) u_engine (
        .clk                 (clk),
        .rst_n               (rst_n),
        .sweep_engine_slot_s1(sweep_slot_s1),
        .hold_engine_strip_s1(hold_strip_s1),
        .ctl_engine_load_map (load_map_s0),
        .csr_engine_map      (csr_tpg_cfg.strip_map[SLOTS_PER_ENGINE*e+:SLOTS_PER_ENGINE]),
        .cfg_engine_taps_s2  (cfg_taps),
        .cfg_engine_shift_s5 (cfg_shift),
        .engine_tower_peak_s6(engine_peak_s6[e])
    );
  end

  // towers
  gt_tpg_tower u_tower (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_tower_load_s6   (tower_load_s6),
      .engine_tower_peak_s6(engine_peak_s6),
      .tower_et_s7         (tower_et_s7),
      .tower_error_s7      (tower_error_s7),
      .tower_fg_pairs_s7   (tower_fg_pairs_s7)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s7  <= 1'b0;
      valid_s8  <= 1'b0;
      valid_s9  <= 1'b0;
      valid_s10 <= 1'b0;
      valid_s11 <= 1'b0;
      valid_s12 <= 1'b0;
      tag_s7    <= '0;
    end else begin
      valid_s7  <= tower_load_s6;
      valid_s8  <= valid_s7;
      valid_s9  <= valid_s8;
      valid_s10 <= valid_s9;
      valid_s11 <= valid_s10;
      valid_s12 <= valid_s11;
      if (tower_load_s6) begin
        tag_s7 <= tag_s6;
      end
    end
  end

  // fine grain
  gt_tpg_fg u_fg (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctl_fg_valid_s7       (valid_s7),
      .ctl_fg_valid_s8       (valid_s8),
      .ctl_fg_valid_s9       (valid_s9),
      .cfg_fg_settings_s7    (cfg_fg_settings),
      .tower_et_s7           (tower_et_s7),
      .tower_fg_pairs_s7     (tower_fg_pairs_s7),
      .fg_prim_fine_grain_s10(fine_grain_s10)
  );

  // compression
  gt_tpg_compress u_compress (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctl_compress_valid_s7  (valid_s7),
      .ctl_compress_valid_s8  (valid_s8),
      .ctl_compress_valid_s9  (valid_s9),
      .ctl_compress_valid_s10 (valid_s10),
      .ctl_compress_valid_s11 (valid_s11),
      .cfg_compress_segment_s7(cfg_segment),
      .tower_et_s7            (tower_et_s7),
      .compress_prim_cet_s12  (cet_s12)
  );

  // primitive fields that wait for the compression
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_s12        <= '0;
      error_s12      <= '0;
      fine_grain_s12 <= '0;
    end else if (valid_s11) begin
      tag_s12        <= tag_s7;
      error_s12      <= tower_error_s7;
      fine_grain_s12 <= fine_grain_s10;
    end
  end

  // outputs
  assign tpg_et.tag = tag_s7;
  assign tpg_et.tower_error = tower_error_s7;
  assign tpg_et.et = tower_et_s7;
  assign tpg_et_valid = valid_s7;

  assign tpg_prim.tag = tag_s12;
  assign tpg_prim.tower_error = error_s12;
  assign tpg_prim.fine_grain = fine_grain_s12;
  assign tpg_prim.cet = cet_s12;
  assign tpg_prim_valid = valid_s12;

endmodule
