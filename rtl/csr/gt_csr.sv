module gt_csr
  import gt_pkg::*;
  import gt_regs_pkg::*;
  import gt_csr_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst_n,
    // APB4 slave
    input  logic                                               psel,
    input  logic                                               penable,
    input  logic                                               pwrite,
    input  logic             [              15:0]              paddr,
    input  logic             [              31:0]              pwdata,
    input  logic             [               3:0]              pstrb,
    input  logic             [               2:0]              pprot,
    output logic             [              31:0]              prdata,
    output logic                                               pready,
    output logic                                               pslverr,
    output logic                                               irq_o,
    // timing, and the apply of the shadow copies at BC0
    input  gt_timing_t                                         tcd_timing,
    input  logic                                               tcd_csr_apply,
    // configuration, active copies
    output gt_timing_cfg_t                                     csr_timing_cfg,
    output gt_throttle_cfg_t                                   csr_throttle_cfg,
    output gt_lrx_cfg_t                                        csr_lrx_cfg,
    output gt_bxa_cfg_t                                        csr_bxa_cfg,
    output logic                                               csr_bxa_hist_start,
    output logic                                               csr_bxa_apply,
    output gt_tpg_cfg_t                                        csr_tpg_cfg,
    output gt_tet_cfg_t                                        csr_tet_cfg,
    output gt_clu_cfg_t                                        csr_clu_cfg,
    output gt_met_cfg_t                                        csr_met_cfg,
    output gt_srp_cfg_t                                        csr_srp_cfg,
    output gt_readout_cfg_t                                    csr_readout_cfg,
    output gt_cal_cfg_t                                        csr_cal_cfg,
    output logic                                               csr_cal_start,
    output logic                                               csr_cal_stop,
    output gt_inject_t                                         csr_inject,
    input  logic                                               inject_csr_done,
    // status and counter events
    input  gt_throttle_e                                       tcd_csr_throttle,
    input  logic                                               tcd_csr_running,
    input  logic                                               tcd_csr_synced,
    input  gt_oos_cause_t                                      tcd_csr_oos_cause,
    input  logic             [     NUM_LINKS-1:0]              lrx_csr_locked,
    input  gt_tl_events_t    [     NUM_LINKS-1:0]              lrx_csr_events,
    input  logic             [     NUM_LINKS-1:0]              bxa_csr_mismatch,
    input  gt_hist_status_t                                    bxa_csr_hist_status,
    input  logic                                               bxa_csr_delay_write,
    input  logic                                               bxa_csr_delay_apply,
    input  logic             [     NUM_LINKS-1:0][DELAY_W-1:0] bxa_csr_delay,
    input  logic             [NUM_HALO_PORTS-1:0]              srp_csr_halo_missing,
    input  gt_l1b_events_t                                     l1b_csr_events,
    input  logic             [       EVENT_W-1:0]              l1b_csr_next_event,
    input  gt_rl_events_t    [     NUM_LINKS-1:0]              rin_csr_events,
    input  logic                                               evb_csr_reject,
    input  logic             [     BLOCK_PTR_W:0]              evb_csr_occupancy,
    input  gt_cal_status_t                                     cal_csr_status,
    input  gt_cal_events_t                                     cal_csr_events,
    // output stream tap for the spy buffer
    input  logic             [        BEAT_W-1:0]              axis_csr_tdata,
    input  logic                                               axis_csr_tlast,
    input  logic                                               axis_csr_tvalid,
    input  logic                                               axis_csr_tready,
    // local-DAQ port
    output gt_ldq_cfg_t                                        csr_ldq_cfg,
    output logic                                               csr_ldq_cfg_write,
    input  logic             [    LDQ_FILL_W-1:0]              ldq_csr_fill,
    input  logic                                               ldq_csr_copied,
    input  logic                                               ldq_csr_dropped
);

  localparam int unsigned DelaysPerWord = DATA_W / DELAY_W;
  localparam int unsigned StripsPerWord = DATA_W / STRIP_INDEX_W;
  localparam logic [ORBIT_LEN_W-1:0] OrbitLenMin = ORBIT_LEN_W'(ORBIT_LEN_MIN);
  localparam logic [ORBIT_LEN_W-1:0] OrbitLenMax = ORBIT_LEN_W'(ORBIT_LEN_MAX);

  gt_csr_read_t                                     regs_apb_read;
  gt_csr_read_t                                     ctrl_apb_read;
  gt_csr_read_t                                     status_apb_read;
  gt_csr_read_t                                     shadow_apb_read;
  gt_csr_read_t                                     counters_apb_read;
  gt_csr_read_t                                     scrub_apb_read;
  gt_csr_read_t                                     spy_apb_read;
  gt_csr_read_t                                     ldq_apb_read;
  logic                                             spy_apb_window_hit;
  logic          [          DATA_W-1:0]             spy_apb_rdata;
  logic          [          ADDR_W-1:0]             apb_regs_addr;
  logic                                             apb_spy_read_start;
  gt_csr_write_t                                    apb_regs_write;

  // verilator lint_off UNUSEDSIGNAL
  // bits outside the fields are constant zero, and some words only feed reads
  logic          [       NUM_PLAIN-1:0][DATA_W-1:0] ctrl_plain;
  logic          [    SHADOW_WORDS-1:0][DATA_W-1:0] shadow_active;
  logic          [    SHADOW_WORDS-1:0][DATA_W-1:0] shadow_config;
  logic          [          DATA_W-1:0]             ctrl_filter_min;
  logic          [          DATA_W-1:0]             ctrl_filter_max;
  logic          [          DATA_W-1:0]             ctrl_inject;
  // verilator lint_on UNUSEDSIGNAL

  logic                                             ctrl_counter_clear;
  logic                                             ctrl_spy_arm;
  logic                                             ctrl_shadow_inject;
  logic          [          ADDR_W-1:0]             ctrl_shadow_inject_addr;
  logic          [                 6:0]             ctrl_shadow_inject_bit;
  logic          [    SHADOW_WORDS-1:0]             shadow_active_parity;
  logic                                             scrub_shadow_repair;
  logic          [  SHADOW_INDEX_W-1:0]             scrub_shadow_repair_index;
  logic                                             spy_status_done;
  logic                                             ldq_status_drop;
  logic                                             shadow_hold;
  logic                                             tcd_shadow_apply;
  logic                                             shadow_apply_q;
  logic                                             bxa_shadow_delay_apply;
  logic          [LINK_DELAY_COUNT-1:0][DATA_W-1:0] bxa_shadow_delay;
  logic          [       NUM_LINKS-1:0]             lrx_bad_frame;
  logic          [       NUM_LINKS-1:0]             lrx_lock_lost;
  logic          [       NUM_LINKS-1:0]             rin_readout_error;
  logic          [     ORBIT_LEN_W-1:0]             orbit_len;
  logic          [    CAL_COUNTERS-1:0]             cal_counted;
  logic                                             inputs_unused;

  // APB port
  gt_csr_apb u_apb (
      .clk               (clk),
      .rst_n             (rst_n),
      .psel              (psel),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .apb_regs_addr     (apb_regs_addr),
      .regs_apb_read     (regs_apb_read),
      .spy_apb_hit       (spy_apb_window_hit),
      .spy_apb_rdata     (spy_apb_rdata),
      .apb_spy_read_start(apb_spy_read_start),
      .apb_regs_write    (apb_regs_write)
  );

  // read decode of every block
  always_comb begin
    regs_apb_read.hit = ctrl_apb_read.hit || status_apb_read.hit || shadow_apb_read.hit
        || counters_apb_read.hit || scrub_apb_read.hit || spy_apb_read.hit || ldq_apb_read.hit;
    regs_apb_read.read_only = (ctrl_apb_read.hit && ctrl_apb_read.read_only)
        || (status_apb_read.hit && status_apb_read.read_only)
        || (shadow_apb_read.hit && shadow_apb_read.read_only)
        || (counters_apb_read.hit && counters_apb_read.read_only)
        || (scrub_apb_read.hit && scrub_apb_read.read_only)
        || (spy_apb_read.hit && spy_apb_read.read_only)
        || (ldq_apb_read.hit && ldq_apb_read.read_only);
    regs_apb_read.data = ctrl_apb_read.data | status_apb_read.data | shadow_apb_read.data
        | counters_apb_read.data | scrub_apb_read.data | spy_apb_read.data | ldq_apb_read.data;
  end

  // plain registers, commands and injection
  gt_csr_ctrl u_ctrl (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .apb_ctrl_addr          (apb_regs_addr),
      .ctrl_apb_read          (ctrl_apb_read),
      .apb_ctrl_write         (apb_regs_write),
      .ctrl_plain             (ctrl_plain),
      .ctrl_counter_clear     (ctrl_counter_clear),
      .ctrl_hist_start        (csr_bxa_hist_start),
      .ctrl_spy_arm           (ctrl_spy_arm),
      .ctrl_cal_start         (csr_cal_start),
      .ctrl_cal_stop          (csr_cal_stop),
      .ctrl_filter_min        (ctrl_filter_min),
      .ctrl_filter_max        (ctrl_filter_max),
      .ctrl_inject            (ctrl_inject),
      .inject_csr_done        (inject_csr_done),
      .ctrl_shadow_inject     (ctrl_shadow_inject),
      .ctrl_shadow_inject_addr(ctrl_shadow_inject_addr),
      .ctrl_shadow_inject_bit (ctrl_shadow_inject_bit)
  );

  // status, sticky bits and interrupt
  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      lrx_bad_frame[link] = lrx_csr_events[link].bad_frame;
      lrx_lock_lost[link] = lrx_csr_events[link].lock_lost;
      rin_readout_error[link] = rin_csr_events[link].crc || rin_csr_events[link].length
          || rin_csr_events[link].timeout || rin_csr_events[link].missing;
    end
  end

  gt_csr_status u_status (
      .clk                  (clk),
      .rst_n                (rst_n),
      .apb_status_addr      (apb_regs_addr),
      .status_apb_read      (status_apb_read),
      .apb_status_write     (apb_regs_write),
      .tcd_csr_bunch        (tcd_timing.bunch),
      .tcd_csr_orbit        (tcd_timing.orbit),
      .tcd_csr_throttle     (tcd_csr_throttle),
      .tcd_csr_running      (tcd_csr_running),
      .tcd_csr_synced       (tcd_csr_synced),
      .tcd_csr_oos_cause    (tcd_csr_oos_cause),
      .lrx_csr_locked       (lrx_csr_locked),
      .lrx_csr_lock_lost    (lrx_lock_lost),
      .bxa_csr_hist_status  (bxa_csr_hist_status),
      .srp_csr_halo_missing (srp_csr_halo_missing),
      .l1b_csr_ecc_double   (l1b_csr_events.ecc_double),
      .l1b_csr_lost         (l1b_csr_events.lost_event),
      .l1b_csr_run_merge    (l1b_csr_events.run_merge),
      .l1b_csr_next_event   (l1b_csr_next_event),
      .rin_csr_readout_error(rin_readout_error),
      .cal_csr_status       (cal_csr_status),
      .cal_csr_done         (cal_csr_events.done),
      .scrub_status_parity  (scrub_shadow_repair),
      .spy_status_done      (spy_status_done),
      .ldq_status_drop      (ldq_status_drop),
      .ctrl_irq_mask        (ctrl_plain[PLAIN_IRQ_MASK][IRQ_MASK_ENABLE_LSB+:IRQ_MASK_ENABLE_W]),
      .irq_o                (irq_o)
  );

  // Shadowed registers, applied at BC0 unless held. The hold is the stored
  // bit, so a write of CTRL in the apply cycle acts from the next BC0.
  assign shadow_hold = ctrl_plain[PLAIN_CTRL][CTRL_SHADOW_HOLD_LSB];
  assign tcd_shadow_apply = tcd_csr_apply && !shadow_hold;
  assign bxa_shadow_delay = bxa_csr_delay;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_apply_q <= 1'b0;
    end else begin
      shadow_apply_q <= tcd_shadow_apply;
    end
  end

  assign csr_bxa_apply = shadow_apply_q;

  // An auto-align result staged in the apply cycle or the one after it comes
  // from a run that ended before the apply, so it is applied with the write.
  // The alignment unit flags the earlier cases.
  assign bxa_shadow_delay_apply = bxa_csr_delay_apply || tcd_shadow_apply || shadow_apply_q;

  gt_csr_shadow u_shadow (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .apb_shadow_addr          (apb_regs_addr),
      .shadow_apb_read          (shadow_apb_read),
      .apb_shadow_write         (apb_regs_write),
      .bxa_shadow_delay_write   (bxa_csr_delay_write),
      .bxa_shadow_delay_apply   (bxa_shadow_delay_apply),
      .bxa_shadow_delay         (bxa_shadow_delay),
      .tcd_shadow_apply         (tcd_shadow_apply),
      .ctrl_shadow_inject       (ctrl_shadow_inject),
      .ctrl_shadow_inject_addr  (ctrl_shadow_inject_addr),
      .ctrl_shadow_inject_bit   (ctrl_shadow_inject_bit),
      .scrub_shadow_repair      (scrub_shadow_repair),
      .scrub_shadow_repair_index(scrub_shadow_repair_index),
      .shadow_active            (shadow_active),
      .shadow_active_parity     (shadow_active_parity),
      .shadow_config            (shadow_config)
  );

  gt_csr_scrub u_scrub (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .shadow_active            (shadow_active),
      .shadow_active_parity     (shadow_active_parity),
      .scrub_shadow_repair      (scrub_shadow_repair),
      .scrub_shadow_repair_index(scrub_shadow_repair_index),
      .ctrl_counter_clear       (ctrl_counter_clear),
      .apb_scrub_addr           (apb_regs_addr),
      .scrub_apb_read           (scrub_apb_read)
  );

  // error counters
  assign cal_counted = {
    cal_csr_events.skipped,
    cal_csr_events.missed,
    cal_csr_events.refused,
    cal_csr_events.read_out,
    cal_csr_events.fired
  };

  gt_csr_counters u_counters (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl_counter_clear  (ctrl_counter_clear),
      .lrx_csr_bad_frame   (lrx_bad_frame),
      .lrx_csr_lock_lost   (lrx_lock_lost),
      .bxa_csr_mismatch    (bxa_csr_mismatch),
      .rin_csr_events      (rin_csr_events),
      .srp_csr_halo_missing(srp_csr_halo_missing),
      .l1b_csr_events      (l1b_csr_events),
      .evb_csr_reject      (evb_csr_reject),
      .evb_csr_occupancy   (evb_csr_occupancy),
      .cal_csr_counted     (cal_counted),
      .apb_counters_addr   (apb_regs_addr),
      .counters_apb_read   (counters_apb_read)
  );

  // spy buffer
  gt_csr_spy u_spy (
      .clk               (clk),
      .rst_n             (rst_n),
      .axis_csr_tdata    (axis_csr_tdata),
      .axis_csr_tlast    (axis_csr_tlast),
      .axis_csr_tvalid   (axis_csr_tvalid),
      .axis_csr_tready   (axis_csr_tready),
      .ctrl_spy_arm      (ctrl_spy_arm),
      .ctrl_spy_event    (ctrl_plain[PLAIN_SPY_CFG][SPY_CFG_EVENT_LSB+:SPY_CFG_EVENT_W]),
      .spy_status_done   (spy_status_done),
      .apb_spy_addr      (apb_regs_addr),
      .apb_spy_read_start(apb_spy_read_start),
      .spy_apb_read      (spy_apb_read),
      .spy_apb_window_hit(spy_apb_window_hit),
      .spy_apb_rdata     (spy_apb_rdata)
  );

  // local-DAQ status, counters and the write strobe of its settings
  gt_csr_ldq u_ldq (
      .clk               (clk),
      .rst_n             (rst_n),
      .apb_ldq_addr      (apb_regs_addr),
      .ldq_apb_read      (ldq_apb_read),
      .apb_ldq_write     (apb_regs_write),
      .ctrl_counter_clear(ctrl_counter_clear),
      .ldq_csr_fill      (ldq_csr_fill),
      .ldq_csr_copied    (ldq_csr_copied),
      .ldq_csr_dropped   (ldq_csr_dropped),
      .ldq_cfg_write     (csr_ldq_cfg_write),
      .ldq_status_drop   (ldq_status_drop)
  );

  // local-DAQ selection, in force from the cycle after its write
  always_comb begin
    csr_ldq_cfg.enable = shadow_config[LDQ_CFG_SHADOW][LDQ_CFG_ENABLE_LSB];
    csr_ldq_cfg.select.normal = shadow_config[LDQ_CFG_SHADOW][LDQ_CFG_SEL_NORMAL_LSB];
    csr_ldq_cfg.select.calibration = shadow_config[LDQ_CFG_SHADOW][LDQ_CFG_SEL_CAL_LSB];
    csr_ldq_cfg.select.empty = shadow_config[LDQ_CFG_SHADOW][LDQ_CFG_SEL_EMPTY_LSB];
    csr_ldq_cfg.select.rejected = shadow_config[LDQ_CFG_SHADOW][LDQ_CFG_SEL_REJECTED_LSB];
    csr_ldq_cfg.select.lost = shadow_config[LDQ_CFG_SHADOW][LDQ_CFG_SEL_LOST_LSB];
    csr_ldq_cfg.select.flushed = shadow_config[LDQ_CFG_SHADOW][LDQ_CFG_SEL_FLUSHED_LSB];
    csr_ldq_cfg.prescale = shadow_config[LDQ_CFG_SHADOW][LDQ_CFG_PRESCALE_LSB+:LDQ_CFG_PRESCALE_W];
  end

  // timing and throttle configuration
  always_comb begin
    orbit_len = shadow_config[ORBIT_LEN_SHADOW][ORBIT_LEN_VALUE_LSB+:ORBIT_LEN_VALUE_W];
    if (orbit_len < OrbitLenMin) begin
      orbit_len = OrbitLenMin;
    end else if (orbit_len > OrbitLenMax) begin
      orbit_len = OrbitLenMax;
    end
    csr_timing_cfg.orbit_len = orbit_len;
    csr_timing_cfg.capture_phase =
        shadow_config[TIMING_CFG_SHADOW][TIMING_CFG_CAPTURE_PHASE_LSB+:TIMING_CFG_CAPTURE_PHASE_W];
    csr_timing_cfg.bx_offset =
        shadow_config[TIMING_CFG_SHADOW][TIMING_CFG_BX_OFFSET_LSB+:TIMING_CFG_BX_OFFSET_W];

    csr_throttle_cfg.warn.slots = ctrl_plain[PLAIN_THROTTLE_WARN][THROTTLE_WARN_SLOTS_LSB+:
        THROTTLE_WARN_SLOTS_W];
    csr_throttle_cfg.warn.l1a_fifo = ctrl_plain[PLAIN_THROTTLE_WARN][THROTTLE_WARN_L1A_FIFO_LSB+:
        THROTTLE_WARN_L1A_FIFO_W];
    csr_throttle_cfg.warn.block_beats =
        ctrl_plain[PLAIN_THROTTLE_WARN][THROTTLE_WARN_BLOCK_BEATS_LSB+:THROTTLE_WARN_BLOCK_BEATS_W];
    csr_throttle_cfg.busy.slots = ctrl_plain[PLAIN_THROTTLE_BUSY][THROTTLE_BUSY_SLOTS_LSB+:
        THROTTLE_BUSY_SLOTS_W];
    csr_throttle_cfg.busy.l1a_fifo = ctrl_plain[PLAIN_THROTTLE_BUSY][THROTTLE_BUSY_L1A_FIFO_LSB+:
        THROTTLE_BUSY_L1A_FIFO_W];
    csr_throttle_cfg.busy.block_beats =
        ctrl_plain[PLAIN_THROTTLE_BUSY][THROTTLE_BUSY_BLOCK_BEATS_LSB+:THROTTLE_BUSY_BLOCK_BEATS_W];
    csr_throttle_cfg.hyst.slots = ctrl_plain[PLAIN_THROTTLE_HYST][THROTTLE_HYST_SLOTS_LSB+:
        THROTTLE_HYST_SLOTS_W];
    csr_throttle_cfg.hyst.l1a_fifo = ctrl_plain[PLAIN_THROTTLE_HYST][THROTTLE_HYST_L1A_FIFO_LSB+:
        THROTTLE_HYST_L1A_FIFO_W];
    csr_throttle_cfg.hyst.block_beats =
        ctrl_plain[PLAIN_THROTTLE_HYST][THROTTLE_HYST_BLOCK_BEATS_LSB+:THROTTLE_HYST_BLOCK_BEATS_W];
  end

  // trigger link receivers and alignment
  always_comb begin
    csr_lrx_cfg.unlock_count =
        ctrl_plain[PLAIN_LRX_CFG][LRX_CFG_UNLOCK_COUNT_LSB+:LRX_CFG_UNLOCK_COUNT_W];

    for (int word = 0; word < LINK_DELAY_COUNT; word++) begin
      for (int position = 0; position < DelaysPerWord; position++) begin
        csr_bxa_cfg.delay[DelaysPerWord*word+position] =
            shadow_config[LINK_DELAY_SHADOW+word*LINK_DELAY_SHADOW_STEP][DELAY_W*position+:DELAY_W];
      end
    end
    csr_bxa_cfg.hist_auto_align = ctrl_plain[PLAIN_HIST_CFG][HIST_CFG_AUTO_ALIGN_LSB];
    csr_bxa_cfg.hist_orbits = ctrl_plain[PLAIN_HIST_CFG][HIST_CFG_ORBITS_LSB+:HIST_CFG_ORBITS_W];
    csr_bxa_cfg.hist_window_start =
        ctrl_plain[PLAIN_HIST_CFG][HIST_CFG_WINDOW_START_LSB+:HIST_CFG_WINDOW_START_W];
    csr_bxa_cfg.hist_gap_len = ctrl_plain[PLAIN_HIST_GAP][HIST_GAP_GAP_LEN_LSB+:HIST_GAP_GAP_LEN_W];
    csr_bxa_cfg.hist_near_empty =
        ctrl_plain[PLAIN_HIST_GAP][HIST_GAP_NEAR_EMPTY_LSB+:HIST_GAP_NEAR_EMPTY_W];
    csr_bxa_cfg.hist_occupancy_level =
        ctrl_plain[PLAIN_HIST_GAP][HIST_GAP_OCC_LEVEL_LSB+:HIST_GAP_OCC_LEVEL_W];
    csr_bxa_cfg.hist_mask_enable = shadow_config[HIST_MASK_SHADOW][HIST_MASK_ENABLE_LSB];
    csr_bxa_cfg.hist_mask_start =
        shadow_config[HIST_MASK_SHADOW][HIST_MASK_START_LSB+:HIST_MASK_START_W];
    csr_bxa_cfg.hist_mask_length =
        shadow_config[HIST_MASK_SHADOW][HIST_MASK_LENGTH_LSB+:HIST_MASK_LENGTH_W];
  end

  // primitive generator
  always_comb begin
    for (int word = 0; word < STRIP_MAP_COUNT; word++) begin
      for (int position = 0; position < StripsPerWord; position++) begin
        csr_tpg_cfg.strip_map[StripsPerWord*word+position] = shadow_config[STRIP_MAP_SHADOW+word*
            STRIP_MAP_SHADOW_STEP][STRIP_INDEX_W*position+:STRIP_INDEX_W];
      end
    end
    for (int tap = 0; tap < NUM_TAPS; tap++) begin
      csr_tpg_cfg.taps[tap] =
          shadow_config[TPG_TAP_SHADOW+tap*TPG_TAP_SHADOW_STEP][TPG_TAP_VALUE_LSB+:TPG_TAP_VALUE_W];
    end
    csr_tpg_cfg.five_tap = shadow_config[TPG_CFG_SHADOW][TPG_CFG_FIVE_TAP_LSB];
    csr_tpg_cfg.shift = shadow_config[TPG_CFG_SHADOW][TPG_CFG_SHIFT_LSB+:TPG_CFG_SHIFT_W];
    csr_tpg_cfg.fg_ratio = shadow_config[TPG_CFG_SHADOW][TPG_CFG_FG_RATIO_LSB+:TPG_CFG_FG_RATIO_W];
    csr_tpg_cfg.fg_min_et =
        shadow_config[TPG_FG_MIN_SHADOW][TPG_FG_MIN_VALUE_LSB+:TPG_FG_MIN_VALUE_W];
    for (int segment = 0; segment < NUM_SEGMENTS; segment++) begin
      csr_tpg_cfg.segment[segment].start = shadow_config[SEGMENT_A_SHADOW+segment*
          SEGMENT_A_SHADOW_STEP][SEGMENT_A_START_LSB+:SEGMENT_A_START_W];
      csr_tpg_cfg.segment[segment].base = shadow_config[SEGMENT_A_SHADOW+segment*
          SEGMENT_A_SHADOW_STEP][SEGMENT_A_BASE_LSB+:SEGMENT_A_BASE_W];
      csr_tpg_cfg.segment[segment].slope = shadow_config[SEGMENT_B_SHADOW+segment*
          SEGMENT_B_SHADOW_STEP][SEGMENT_B_SLOPE_LSB+:SEGMENT_B_SLOPE_W];
    end
  end

  // total energy, cluster finder and selective readout
  always_comb begin
    csr_tet_cfg.offset = shadow_config[TET_OFFSET_SHADOW][TET_OFFSET_VALUE_LSB+:TET_OFFSET_VALUE_W];
    csr_tet_cfg.window_min = shadow_config[TET_MIN_SHADOW][TET_MIN_VALUE_LSB+:TET_MIN_VALUE_W];
    csr_tet_cfg.window_max = shadow_config[TET_MAX_SHADOW][TET_MAX_VALUE_LSB+:TET_MAX_VALUE_W];

    csr_clu_cfg.seed_thr = shadow_config[CLU_SEED_SHADOW][CLU_SEED_VALUE_LSB+:CLU_SEED_VALUE_W];
    csr_clu_cfg.shift = shadow_config[CLU_CFG_SHADOW][CLU_CFG_SHIFT_LSB+:CLU_CFG_SHIFT_W];
    csr_clu_cfg.iso_frac = shadow_config[CLU_CFG_SHADOW][CLU_CFG_ISO_FRAC_LSB+:CLU_CFG_ISO_FRAC_W];

    for (int tower = 0; tower < NUM_TOWERS; tower++) begin
      csr_srp_cfg.low_thr[tower] = shadow_config[SRP_THR_SHADOW+tower*SRP_THR_SHADOW_STEP][
          SRP_THR_LOW_LSB+:SRP_THR_LOW_W];
      csr_srp_cfg.high_thr[tower] = shadow_config[SRP_THR_SHADOW+tower*SRP_THR_SHADOW_STEP][
          SRP_THR_HIGH_LSB+:SRP_THR_HIGH_W];
    end
    csr_srp_cfg.halo_deadline =
        ctrl_plain[PLAIN_SRP_CFG][SRP_CFG_HALO_DEADLINE_LSB+:SRP_CFG_HALO_DEADLINE_W];
    csr_srp_cfg.halo_enable =
        ctrl_plain[PLAIN_SRP_CFG][SRP_CFG_HALO_ENABLE_LSB+:SRP_CFG_HALO_ENABLE_W];
  end

  // transverse-energy sums
  always_comb begin
    csr_met_cfg.enable = shadow_config[MET_CFG_SHADOW][MET_CFG_ENABLE_LSB];
    csr_met_cfg.min_et = shadow_config[MET_CFG_SHADOW][MET_CFG_MIN_LSB+:MET_CFG_MIN_W];
    csr_met_cfg.shift  = shadow_config[MET_CFG_SHADOW][MET_CFG_SHIFT_LSB+:MET_CFG_SHIFT_W];
    for (int tower = 0; tower < NUM_TOWERS; tower++) begin
      csr_met_cfg.coef_x[tower] = shadow_config[MET_COEF_SHADOW+tower*MET_COEF_SHADOW_STEP][
          MET_COEF_CX_LSB+:MET_COEF_CX_W];
      csr_met_cfg.coef_y[tower] = shadow_config[MET_COEF_SHADOW+tower*MET_COEF_SHADOW_STEP][
          MET_COEF_CY_LSB+:MET_COEF_CY_W];
    end
  end

  // readout path
  always_comb begin
    csr_readout_cfg.latency =
        ctrl_plain[PLAIN_L1B_LATENCY][L1B_LATENCY_VALUE_LSB+:L1B_LATENCY_VALUE_W];
    csr_readout_cfg.zs_mode = shadow_config[ZS_CFG_SHADOW][ZS_CFG_MODE_LSB+:ZS_CFG_MODE_W];
    csr_readout_cfg.zs_normal = shadow_config[ZS_THR_SHADOW][ZS_THR_NORMAL_LSB+:ZS_THR_NORMAL_W];
    csr_readout_cfg.zs_minimal = shadow_config[ZS_THR_SHADOW][ZS_THR_MINIMAL_LSB+:ZS_THR_MINIMAL_W];
    for (int link = 0; link < NUM_LINKS; link++) begin
      csr_readout_cfg.force_mask[link] = shadow_config[FORCE_MASK_SHADOW+link*
          FORCE_MASK_SHADOW_STEP][FORCE_MASK_MASK_LSB+:FORCE_MASK_MASK_W];
    end
    csr_readout_cfg.timeout =
        ctrl_plain[PLAIN_RIN_TIMEOUT][RIN_TIMEOUT_VALUE_LSB+:RIN_TIMEOUT_VALUE_W];
    csr_readout_cfg.filter_enable = ctrl_plain[PLAIN_FILTER_CFG][FILTER_CFG_ENABLE_LSB];
    csr_readout_cfg.filter_min = FILTER_SUM_W'(ctrl_filter_min);
    csr_readout_cfg.filter_max = FILTER_SUM_W'(ctrl_filter_max);
    csr_readout_cfg.filter_pedestal =
        ctrl_plain[PLAIN_FILTER_PEDESTAL][FILTER_PEDESTAL_VALUE_LSB+:FILTER_PEDESTAL_VALUE_W];
    csr_readout_cfg.filter_thr_loss =
        ctrl_plain[PLAIN_FILTER_THR_LOSS][FILTER_THR_LOSS_VALUE_LSB+:FILTER_THR_LOSS_VALUE_W];

    csr_readout_cfg.time_cfg.mode =
        gt_time_mode_e'(shadow_config[TIME_CFG_SHADOW][TIME_CFG_MODE_LSB+:TIME_CFG_MODE_W]);
    csr_readout_cfg.time_cfg.window_low =
        shadow_config[TIME_CFG_SHADOW][TIME_CFG_TLO_LSB+:TIME_CFG_TLO_W];
    csr_readout_cfg.time_cfg.window_high =
        shadow_config[TIME_CFG_SHADOW][TIME_CFG_THI_LSB+:TIME_CFG_THI_W];
    csr_readout_cfg.time_cfg.pedestal =
        shadow_config[TIME_PED_SHADOW][TIME_PED_PEDESTAL_LSB+:TIME_PED_PEDESTAL_W];
    csr_readout_cfg.time_cfg.amp_min =
        shadow_config[TIME_AMP_SHADOW][TIME_AMP_MIN_LSB+:TIME_AMP_MIN_W];
    csr_readout_cfg.cal_zs_mode =
        shadow_config[CAL_CFG_SHADOW][CAL_CFG_ZS_MODE_LSB+:CAL_CFG_ZS_MODE_W];
  end

  // calibration sequencer, values as stored
  always_comb begin
    csr_cal_cfg.steps = shadow_config[CAL_CFG_SHADOW][CAL_CFG_STEPS_LSB+:CAL_CFG_STEPS_W];
    csr_cal_cfg.loop_enable = shadow_config[CAL_CFG_SHADOW][CAL_CFG_LOOP_LSB];
    csr_cal_cfg.zs_mode = shadow_config[CAL_CFG_SHADOW][CAL_CFG_ZS_MODE_LSB+:CAL_CFG_ZS_MODE_W];
    csr_cal_cfg.period = shadow_config[CAL_CFG_SHADOW][CAL_CFG_PERIOD_LSB+:CAL_CFG_PERIOD_W];
    csr_cal_cfg.fire_bunch =
        shadow_config[CAL_FIRE_SHADOW][CAL_FIRE_FIRE_BUNCH_LSB+:CAL_FIRE_FIRE_BUNCH_W];
    csr_cal_cfg.delay = shadow_config[CAL_FIRE_SHADOW][CAL_FIRE_DELAY_LSB+:CAL_FIRE_DELAY_W];
    for (int step = 0; step < CAL_STEPS; step++) begin
      csr_cal_cfg.step[step].amplitude = shadow_config[CAL_STEP_SHADOW+step*CAL_STEP_SHADOW_STEP][
          CAL_STEP_AMPLITUDE_LSB+:CAL_STEP_AMPLITUDE_W];
      csr_cal_cfg.step[step].count = shadow_config[CAL_STEP_SHADOW+step*CAL_STEP_SHADOW_STEP][
          CAL_STEP_COUNT_LSB+:CAL_STEP_COUNT_W];
      csr_cal_cfg.step[step].tower_mask = shadow_config[CAL_MASK_SHADOW+step*
          CAL_MASK_SHADOW_STEP][CAL_MASK_MASK_LSB+:CAL_MASK_MASK_W];
    end
  end

  // error injection for the units
  always_comb begin
    csr_inject.target = gt_inject_target_e'(ctrl_inject[INJECT_TARGET_LSB+:INJECT_TARGET_W]);
    csr_inject.link   = ctrl_inject[INJECT_LINK_LSB+:INJECT_LINK_W];
    csr_inject.bit_a  = ctrl_inject[INJECT_BIT_A_LSB+:INJECT_BIT_A_W];
    csr_inject.bit_b  = ctrl_inject[INJECT_BIT_B_LSB+:INJECT_BIT_B_W];
    csr_inject.word   = ctrl_inject[INJECT_WORD_LSB+:INJECT_WORD_W];
  end

  // The protection bits are ignored, penable is implied by the transfer
  // state, the link mismatch bit is counted from the alignment unit, and the
  // timing broadcast only supplies the bunch and orbit.
  always_comb begin
    inputs_unused = ^{pprot, penable};
    for (int link = 0; link < NUM_LINKS; link++) begin
      inputs_unused ^= lrx_csr_events[link].mismatch;
    end
    inputs_unused ^= ^{tcd_timing.running, tcd_timing.xing_start, tcd_timing.phase,
        tcd_timing.xing, tcd_timing.bc0, tcd_timing.l1a, tcd_timing.resync, tcd_timing.ecr};
  end

endmodule
