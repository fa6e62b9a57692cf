module gt_cal_fv
  import gt_pkg::*;
#(
    // 0 proves the record and the mark, 1 the test pulse, 2 the counter pulses, 3 covers
    parameter int unsigned CHECK = 0
) (
    input logic                       clk,
    input logic            [FC_W-1:0] fc_cmd,
    input logic                       fc_strobe,
    input gt_timing_cfg_t             timing_cfg,
    input gt_cal_cfg_t                cal_cfg,
    input logic                       cal_start,
    input logic                       cal_stop,
    input gt_cal_outcome_t            outcome
);

  localparam logic [PHASE_W-1:0] DecidePhase = PHASE_W'(2);

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  // the timing unit takes the settings one cycle later, as at the top level
  gt_timing_cfg_t timing_cfg_q;
  always_ff @(posedge clk) timing_cfg_q <= timing_cfg;

  gt_timing_t    timing;
  gt_throttle_e  throttle;
  gt_throttle_e  throttle_next;
  logic          apply;
  logic          running;
  logic          synced;
  gt_oos_cause_t oos_cause;

  gt_tcd u_tcd (
      .clk                 (clk),
      .rst_n               (rst_n),
      .fc_tcd_cmd          (fc_cmd),
      .fc_tcd_strobe       (fc_strobe),
      .csr_tcd_timing_cfg  (timing_cfg_q),
      .csr_tcd_throttle_cfg('0),
      .l1b_tcd_open_slots  ('0),
      .l1b_tcd_fifo_count  ('0),
      .l1b_tcd_lost        (1'b0),
      .l1b_tcd_runs_full   (1'b0),
      .evb_tcd_occupancy   ('0),
      .tcd_timing          (timing),
      .tcd_throttle        (throttle),
      .tcd_throttle_next   (throttle_next),
      .tcd_csr_apply       (apply),
      .tcd_csr_running     (running),
      .tcd_csr_synced      (synced),
      .tcd_csr_oos_cause   (oos_cause)
  );

  gt_cal_crossing_t                crossing;
  gt_cal_status_t                  status;
  gt_cal_events_t                  events;
  logic                            tp_valid;
  logic           [ CAL_AMP_W-1:0] tp_amplitude;
  logic           [NUM_TOWERS-1:0] tp_tower_mask;

  // the fast-command inputs stand for the port register, which feeds both units
  gt_cal u_cal (
      .clk             (clk),
      .rst_n           (rst_n),
      .tcd_timing      (timing),
      .fc_cal_strobe   (fc_strobe),
      .fc_cal_cmd      (fc_cmd),
      .csr_timing_cfg  (timing_cfg),
      .csr_cal_cfg     (cal_cfg),
      .csr_cal_start   (cal_start),
      .csr_cal_stop    (cal_stop),
      .l1b_cal_outcome (outcome),
      .cal_l1b_crossing(crossing),
      .cal_csr_status  (status),
      .cal_csr_events  (events),
      .tp_valid_o      (tp_valid),
      .tp_amplitude_o  (tp_amplitude),
      .tp_tower_mask_o (tp_tower_mask)
  );

  // the mark as the latency buffer picks it
  gt_cal_mark_t mark;
  assign mark.calibration = timing.xing_start ? crossing.begins : crossing.open;
  assign mark.word = crossing.word;

  // settings change only in the cycle after an apply, and the register
  // block never sends start and stop together
  logic           apply_q;
  gt_cal_cfg_t    cal_cfg_q;
  gt_timing_cfg_t timing_cfg_q2;

  always_ff @(posedge clk) begin
    apply_q       <= apply;
    cal_cfg_q     <= cal_cfg;
    timing_cfg_q2 <= timing_cfg;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assume (apply_q || (cal_cfg == cal_cfg_q && timing_cfg == timing_cfg_q2));
      assume (!(cal_start && cal_stop));
    end
  end

  // The decision cycle, unless a resync strobe in the port register cuts the
  // crossing short there.
  logic                    strobe_resync;
  logic                    decide;

  assign strobe_resync = fc_strobe && fc_cmd[FC_RESYNC];
  assign decide = timing.phase == DecidePhase && !strobe_resync;

  // previous cycle
  logic                    decide_q;
  logic                    strobe_resync_q;
  logic                    bunch_zero_q;
  logic                    bunch_fire_q;
  logic [      XING_W-1:0] xing_q;
  logic [ CAL_DELAY_W-1:0] delay_q;
  logic [CAL_PERIOD_W-1:0] period_q;
  logic                    running_q;
  logic                    tp_valid_q;
  logic                    xing_start_q;

  always_ff @(posedge clk) begin
    decide_q        <= decide;
    strobe_resync_q <= strobe_resync;
    bunch_zero_q    <= timing.bunch == '0;
    bunch_fire_q    <= timing.bunch == cal_cfg.fire_bunch;
    xing_q          <= timing.xing;
    delay_q         <= cal_cfg.delay;
    period_q        <= cal_cfg.period;
    running_q       <= status.running;
    tp_valid_q      <= tp_valid;
    xing_start_q    <= timing.xing_start;
  end

  // commands as software gave them: stopped, waiting for the sync, waiting
  // for the orbit, or live
  typedef enum logic [1:0] {
    SEQ_IDLE  = 2'd0,
    SEQ_SYNC  = 2'd1,
    SEQ_ORBIT = 2'd2,
    SEQ_LIVE  = 2'd3
  } seq_e;

  seq_e seq_q;
  logic sync_before_q;
  logic stopped_q;
  logic armed_at_decision_q;
  logic cal_start_q;
  logic cal_stop_q;

  // A command acts at the first decision after its pulse, so the model takes
  // the pulses a cycle late. An ECR counts from the cycle after the pulse.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_q               <= SEQ_IDLE;
      sync_before_q       <= 1'b0;
      stopped_q           <= 1'b0;
      armed_at_decision_q <= 1'b0;
      cal_start_q         <= 1'b0;
      cal_stop_q          <= 1'b0;
    end else begin
      cal_start_q <= cal_start;
      cal_stop_q  <= cal_stop;
      if (cal_stop_q) begin
        seq_q <= SEQ_IDLE;
      end else if (cal_start_q) begin
        seq_q <= (timing.ecr || timing.resync) ? SEQ_ORBIT : SEQ_SYNC;
      end else if (seq_q == SEQ_SYNC && (timing.ecr || timing.resync)) begin
        seq_q <= SEQ_ORBIT;
      end else if (seq_q == SEQ_ORBIT && sync_before_q && armed_at_decision_q && decide
                   && timing.bunch == '0) begin
        seq_q <= SEQ_LIVE;
      end
      // the start crossing comes after the decision that took the start
      if (cal_start) begin
        armed_at_decision_q <= 1'b0;
      end else if (decide) begin
        armed_at_decision_q <= 1'b1;
      end
      if (timing.xing_start) begin
        sync_before_q <= seq_q == SEQ_ORBIT && !cal_start_q && !cal_stop_q;
      end
      if (cal_stop_q) begin
        stopped_q <= 1'b1;
      end else if (cal_start_q) begin
        stopped_q <= 1'b0;
      end
    end
  end

  // Firing orbits, with the orbits left until the next one. The model keeps
  // the counts as the unit does, so the prover finds their equality alone.
  logic [CAL_PERIOD_W-1:0] orbits_left_q;
  logic                    fired_in_orbit_q;
  logic                    in_firing_orbit_q;
  logic                    orbit_decided;
  logic                    start_now;
  logic                    firing_orbit;
  logic [CAL_PERIOD_W-1:0] period_less_one;

  assign period_less_one = (period_q == '0) ? '0 : period_q - 1'b1;
  assign orbit_decided = decide_q && bunch_zero_q;
  assign start_now = orbit_decided && !running_q && status.running;
  assign firing_orbit = orbit_decided ? start_now || (running_q && orbits_left_q == '0)
      : in_firing_orbit_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      orbits_left_q     <= '0;
      fired_in_orbit_q  <= 1'b0;
      in_firing_orbit_q <= 1'b0;
    end else begin
      if (orbit_decided) begin
        in_firing_orbit_q <= firing_orbit;
      end
      if (orbit_decided && firing_orbit) begin
        orbits_left_q <= period_less_one;
      end else if (orbit_decided && running_q) begin
        orbits_left_q <= orbits_left_q - 1'b1;
      end
      if (orbit_decided) begin
        fired_in_orbit_q <= tp_valid;
      end else if (tp_valid) begin
        fired_in_orbit_q <= 1'b1;
      end
    end
  end

  // firings not yet decided, and the calibration crossing of the last firing
  logic [            1:0] outstanding_q;
  logic [            1:0] outstanding_now;
  logic [            1:0] outstanding_in;
  logic [     XING_W-1:0] before_now;
  logic [CAL_DELAY_W-1:0] delay_less_one;
  logic [     XING_W-1:0] before_q;
  logic                   marked_l1a;
  logic                   marked_q;

  assign marked_l1a = mark.calibration && timing.l1a;
  assign outstanding_now = outstanding_q + 2'(tp_valid) - 2'(events.missed) - 2'(marked_l1a);

  // a firing with DELAY 1 can meet its calibration crossing in the cycle of the pulse
  assign outstanding_in = outstanding_q - 2'(events.missed) + 2'(tp_valid);
  // the crossing before the calibration crossing, F + DELAY - 1
  assign delay_less_one = (delay_q == '0) ? '0 : delay_q - 1'b1;
  assign before_now = tp_valid ? xing_q + XING_W'(delay_less_one) : before_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      before_q      <= '0;
      marked_q      <= 1'b0;
    end else begin
      outstanding_q <= outstanding_now;
      before_q      <= before_now;
      if (marked_l1a) begin
        marked_q <= 1'b1;
      end else if (timing.xing_start) begin
        marked_q <= 1'b0;
      end
    end
  end

  // counter pulses seen in the current crossing, which end one cycle after its start
  gt_cal_events_t seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_q <= '0;
    end else if (xing_start_q) begin
      seen_q <= events;
    end else begin
      seen_q <= seen_q | events;
    end
  end

  // properties, checked from the second cycle after reset
  logic checking_q = 1'b0;
  always_ff @(posedge clk) checking_q <= rst_n;

  // Helper invariants that tie the model to the state of the unit, so that
  // k-induction needs no long window. They are proved with the properties.
  logic [1:0] held_mark;
  logic       commands_idle;

  assign held_mark = 2'(u_cal.target_xing_s1_q && !u_cal.target_open_s1_q);
  assign commands_idle = u_cal.command_q == 2'd0 && !cal_start_q && !cal_stop_q;

  always @(posedge clk) begin
    if (checking_q && CHECK < 2) begin
      assert (u_tcd.running_q || (u_tcd.phase_q == '0 && u_tcd.xing_q == '0
              && !u_tcd.xing_start_q && !u_tcd.l1a_q));
      assert (u_tcd.running_q || !(u_cal.pending_q || u_cal.armed_q || u_cal.running_q
              || u_cal.tp_valid_q || u_cal.target_next_q || u_cal.target_xing_s1_q));
    end
  end

  if (CHECK == 0) begin : g_record_helpers
    always @(posedge clk) begin
      if (checking_q) begin
        assert (outstanding_q + 2'(tp_valid) - 2'(events.missed) + held_mark
                == 2'(u_cal.pending_q));
        assert (!u_cal.pending_q || before_now == u_cal.record_before_xing_q);
        assert (!u_cal.target_next_q || (u_cal.pending_q && timing.xing
                == u_cal.record_before_xing_q + XING_W'(timing.xing_start)));
        assert (!u_cal.target_xing_s1_q || u_cal.pending_q);
        assert (!u_cal.target_open_s1_q || u_cal.target_xing_s1_q);
        assert (!u_cal.target_xing_s1_q || timing.xing_start
                || timing.xing == u_cal.record_before_xing_q + 1'b1);
        assert (!(marked_q && u_cal.target_open_s1_q));
        assert (tp_valid == u_cal.tp_valid_q);
      end
    end
  end

  if (CHECK == 1) begin : g_pulse_helpers
    always @(posedge clk) begin
      if (checking_q) begin
        assert (!(u_cal.running_q && commands_idle) || (seq_q == SEQ_LIVE && !stopped_q));
        assert (!u_cal.running_q || u_cal.finishing_q || orbit_decided
                || u_cal.countdown_q == orbits_left_q);
        assert (!u_cal.running_q || u_cal.countdown_zero_q == (u_cal.countdown_q == '0));
        assert (!u_cal.firing_orbit_q || !u_cal.running_q || orbit_decided
                || (in_firing_orbit_q && !fired_in_orbit_q));
        assert (!(u_cal.armed_q && u_cal.running_q));
        assert (!u_cal.finishing_q || u_cal.running_q);
        assert (!(u_cal.armed_q && commands_idle) || (!stopped_q && (seq_q == SEQ_SYNC
                || seq_q == SEQ_ORBIT)));
        assert (!(u_cal.armed_q && commands_idle) || (u_cal.sync_seen_q == (seq_q == SEQ_ORBIT)));
        assert (!(u_cal.armed_q && commands_idle && u_cal.decide)
                || sync_before_q == u_cal.sync_prior_s1_q);
        assert (!(u_cal.armed_q && commands_idle) || armed_at_decision_q);
        // a start or stop waiting for its decision
        assert (u_cal.command_q != 2'd3);
        assert (u_cal.command_q != 2'd1 || !armed_at_decision_q);
        assert (u_cal.command_q != 2'd1 || cal_start_q || cal_stop_q || (!stopped_q
                && (seq_q == SEQ_SYNC || seq_q == SEQ_ORBIT)
                && u_cal.sync_seen_q == (seq_q == SEQ_ORBIT)));
        assert (u_cal.command_q != 2'd2 || cal_start_q || cal_stop_q || (stopped_q
                && seq_q == SEQ_IDLE));
      end
    end
  end

  if (CHECK == 0) begin : g_record
    always @(posedge clk) begin
      if (checking_q) begin
        // at most one calibration crossing pending, and never a decision without one
        assert (outstanding_q <= 2'd1);
        assert (outstanding_q >= 2'(events.missed));
        assert (outstanding_in <= 2'd1);
        assert (outstanding_in >= 2'(marked_l1a));
        assert (outstanding_now == 2'(status.pending)
                || (status.pending && (marked_q || marked_l1a)));
        // the open register only in the cycle after a crossing start, where the pick
        // of the latency buffer equals a mark gated with the decision
        assert (!crossing.open || (xing_start_q && (timing.xing_start
                || timing.phase == DecidePhase)));
        // the mark only with a record, in its calibration crossing, up to the first L1A
        assert (!mark.calibration || (status.pending && outstanding_in == 2'd1));
        assert (!mark.calibration || timing.xing == before_now + 1'b1);
        assert (!mark.calibration || timing.xing_start || timing.phase == DecidePhase);
        assert (!(mark.calibration && marked_q && !timing.xing_start));
      end
    end
  end

  if (CHECK == 1) begin : g_pulse
    always @(posedge clk) begin
      if (checking_q) begin
        // the test pulse: one cycle, after the decision of a FIRE_BUNCH crossing of a
        // firing orbit, once per firing orbit, and only while running after a start
        assert (!(tp_valid && tp_valid_q));
        assert (!tp_valid || (decide_q && bunch_fire_q));
        // nothing fires in a crossing that a resync strobe cut short before its decision
        assert (!tp_valid || !strobe_resync_q);
        assert (!tp_valid || (firing_orbit && ((decide_q && bunch_zero_q) || !fired_in_orbit_q)));
        assert (!tp_valid || (status.running && seq_q == SEQ_LIVE));
        assert (!tp_valid || !stopped_q);
      end
    end
  end

  if (CHECK == 2) begin : g_counters
    always @(posedge clk) begin
      if (checking_q) begin
        // counter pulses at most once per crossing
        assert (!(events.fired && !xing_start_q && seen_q.fired));
        assert (!(events.skipped && !xing_start_q && seen_q.skipped));
        assert (!(events.missed && !xing_start_q && seen_q.missed));
        assert (!(events.done && !xing_start_q && seen_q.done));
        assert (!(events.fired && events.skipped));
      end
    end
  end

  if (CHECK == 3) begin : g_cover
    always @(posedge clk) begin
      if (checking_q) begin
        cover (tp_valid);
        cover (marked_l1a);
        cover (events.missed);
        cover (events.skipped);
        cover (events.done);
        cover (strobe_resync && timing.phase == DecidePhase && status.running);
        cover (strobe_resync_q && events.missed);
      end
    end
  end

endmodule
