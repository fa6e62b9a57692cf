module gt_cal
  import gt_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    // timing broadcast and settings
    input  gt_timing_t                        tcd_timing,
    input  logic                              fc_cal_strobe,
    input  logic             [      FC_W-1:0] fc_cal_cmd,
    input  gt_timing_cfg_t                    csr_timing_cfg,
    input  gt_cal_cfg_t                       csr_cal_cfg,
    input  logic                              csr_cal_start,
    input  logic                              csr_cal_stop,
    // calibration crossing and event outcome
    input  gt_cal_outcome_t                   l1b_cal_outcome,
    output gt_cal_crossing_t                  cal_l1b_crossing,
    // status and counter pulses
    output gt_cal_status_t                    cal_csr_status,
    output gt_cal_events_t                    cal_csr_events,
    // test-pulse port
    output logic                              tp_valid_o,
    output logic             [ CAL_AMP_W-1:0] tp_amplitude_o,
    output logic             [NUM_TOWERS-1:0] tp_tower_mask_o
);

  localparam int unsigned StepCountW = CAL_STEP_W + 1;
  localparam logic [PHASE_W-1:0] StartPhase = PHASE_W'(1);

  typedef enum logic [1:0] {
    COMMAND_NONE  = 2'd0,
    COMMAND_START = 2'd1,
    COMMAND_STOP  = 2'd2
  } command_e;

  // command and start watch
  command_e                            command_q;
  logic                                sync_seen_q;
  logic                                sync_prior_s1_q;

  // crossing compares, one stage ahead of the decision
  logic                                bunch_zero_s1_q;
  logic                                fire_hit_s1_q;
  logic                                fire_late_s1_q;
  logic             [ CAL_DELAY_W-1:0] delay_less_one_s1_q;
  logic                                delay_one_s1_q;
  logic             [CAL_PERIOD_W-1:0] period_reload_s1_q;
  logic                                period_one_s1_q;
  gt_cal_step_cfg_t                    step_cfg_s1_q;

  // calibration crossing look-ahead
  logic                                target_next_q;
  logic                                target_xing_s1_q;
  logic                                target_open_s1_q;

  // sequence state
  logic                                armed_q;
  logic                                running_q;
  logic                                finishing_q;
  logic                                done_q;
  logic                                firing_orbit_q;
  logic             [CAL_PERIOD_W-1:0] countdown_q;
  logic                                countdown_zero_q;
  logic             [  CAL_STEP_W-1:0] step_q;
  logic             [  StepCountW-1:0] step_next_q;
  logic             [ CAL_PULSE_W-1:0] pulse_q;
  logic             [ CAL_PULSE_W-1:0] pulse_next_q;
  logic             [  CAL_PASS_W-1:0] passes_q;

  // pending record, whose amplitude and mask stay in the port registers
  logic                                pending_q;
  logic             [  CAL_STEP_W-1:0] record_step_q;
  logic             [ CAL_PULSE_W-1:0] record_pulse_q;
  logic             [      XING_W-1:0] record_before_xing_q;

  // outputs
  logic                                tp_valid_q;
  logic             [   CAL_AMP_W-1:0] tp_amplitude_q;
  logic             [  NUM_TOWERS-1:0] tp_tower_mask_q;
  gt_cal_events_t                      events_q;

  logic                                decide_next_q;
  logic                                strobe_resync;
  logic                                decide_mark;
  logic                                decide;
  logic                                command_start;
  logic                                command_stop;
  logic                                running_kept;
  logic                                sequencing;
  logic                                starting;
  logic                                orbit_begin;
  logic                                firing_orbit_begin;
  logic                                due_first;
  logic                                due_later;
  logic                                due;
  logic                                decided;
  logic                                taken;
  logic                                pending_kept;
  logic                                skip;
  logic                                fire;
  logic                                pulse_last;
  logic                                step_last;
  logic                                pass_end;
  logic                                ended;
  logic                                mark_first;
  logic             [ CAL_DELAY_W-1:0] delay_less_one;
  logic             [CAL_PERIOD_W-1:0] period_less_one;

  // The decision cycle is phase 2 of the broadcast, phase 3 at the ports. It is
  // taken from a register of phase 1, which keeps the phase compare off the
  // decision path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_next_q <= 1'b0;
    end else begin
      decide_next_q <= tcd_timing.phase == StartPhase;
    end
  end

  // A resync strobe at phase 1 at the ports begins a crossing in the decision
  // cycle, and one at phase 2 is then only in the port register, so either
  // cancels the decision. The calibration crossing is still decided in a
  // crossing cut at phase 2, as gt_l1b marks its L1A there.
  assign strobe_resync = fc_cal_strobe && fc_cal_cmd[FC_RESYNC];
  assign decide_mark = decide_next_q && !tcd_timing.xing_start;
  assign decide = decide_mark && !strobe_resync;

  // start and stop requests
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_q <= COMMAND_NONE;
    end else if (csr_cal_stop) begin
      command_q <= COMMAND_STOP;
    end else if (csr_cal_start) begin
      command_q <= COMMAND_START;
    end else if (decide) begin
      command_q <= COMMAND_NONE;
    end
  end

  // An ECR or resync counts for the start only when it is broadcast after
  // the start pulse, so one already in flight at the write is ignored.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_seen_q <= 1'b0;
    end else if (csr_cal_start) begin
      sync_seen_q <= 1'b0;
    end else if (tcd_timing.ecr || tcd_timing.resync) begin
      sync_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_prior_s1_q <= 1'b0;
    end else if (tcd_timing.xing_start) begin
      sync_prior_s1_q <= sync_seen_q && !csr_cal_start;
    end
  end

  // clamps of the settings
  assign delay_less_one  = (csr_cal_cfg.delay == '0) ? '0 : csr_cal_cfg.delay - 1'b1;
  assign period_less_one = (csr_cal_cfg.period == '0) ? '0 : csr_cal_cfg.period - 1'b1;

  // crossing compares
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bunch_zero_s1_q     <= 1'b0;
      fire_hit_s1_q       <= 1'b0;
      fire_late_s1_q      <= 1'b0;
      delay_less_one_s1_q <= '0;
      delay_one_s1_q      <= 1'b0;
      period_reload_s1_q  <= '0;
      period_one_s1_q     <= 1'b0;
      step_cfg_s1_q       <= '0;
    end else begin
      bunch_zero_s1_q     <= tcd_timing.bunch == '0;
      fire_hit_s1_q       <= tcd_timing.bunch == csr_cal_cfg.fire_bunch;
      fire_late_s1_q      <= ORBIT_LEN_W'(csr_cal_cfg.fire_bunch) >= csr_timing_cfg.orbit_len;
      delay_less_one_s1_q <= delay_less_one;
      delay_one_s1_q      <= csr_cal_cfg.delay <= CAL_DELAY_W'(1);
      period_reload_s1_q  <= period_less_one;
      period_one_s1_q     <= csr_cal_cfg.period <= CAL_PERIOD_W'(1);
      step_cfg_s1_q       <= csr_cal_cfg.step[step_q];
    end
  end

  // decision order: command, pending crossing, firing
  assign command_start = decide && (command_q == COMMAND_START);
  assign command_stop = decide && (command_q == COMMAND_STOP);
  assign running_kept = running_q && !command_start && !command_stop;

  assign starting = decide && armed_q && !command_start && !command_stop && sync_prior_s1_q
      && bunch_zero_s1_q;
  assign sequencing = starting || (running_kept && !finishing_q);

  // The calibration crossing is decided in the cycle after its start, which is
  // its phase 3 at the ports unless a resync strobe began a new crossing
  // there. A record is then still freed, so it can never mark a second L1A.
  assign decided = target_xing_s1_q;
  assign taken = !target_open_s1_q || (decide_mark && tcd_timing.l1a);
  assign pending_kept = pending_q && !decided;

  assign orbit_begin = decide && sequencing && bunch_zero_s1_q;
  assign firing_orbit_begin = starting || (orbit_begin && countdown_zero_q);
  assign due_first = firing_orbit_begin && (fire_late_s1_q || fire_hit_s1_q);
  assign due_later = decide && sequencing && !bunch_zero_s1_q && firing_orbit_q && fire_hit_s1_q
      && !fire_late_s1_q;
  assign due = due_first || due_later;
  assign skip = due && (fire_late_s1_q || pending_kept);
  assign fire = due && !skip;

  // schedule advance, both compares at least
  assign pulse_last = pulse_next_q >= step_cfg_s1_q.count;
  assign step_last = (step_next_q >= csr_cal_cfg.steps) || step_next_q[CAL_STEP_W];
  assign pass_end = pulse_last && step_last;

  assign ended = decided && finishing_q && running_kept;

  // run state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q     <= 1'b0;
      running_q   <= 1'b0;
      finishing_q <= 1'b0;
      done_q      <= 1'b0;
    end else begin
      if (command_stop || starting) begin
        armed_q <= 1'b0;
      end else if (command_start) begin
        armed_q <= 1'b1;
      end

      if (command_start || command_stop || ended) begin
        running_q <= 1'b0;
      end else if (starting) begin
        running_q <= 1'b1;
      end

      if (command_start || command_stop || ended) begin
        finishing_q <= 1'b0;
      end else if (fire && pass_end && !csr_cal_cfg.loop_enable) begin
        finishing_q <= 1'b1;
      end

      if (command_start) begin
        done_q <= 1'b0;
      end else if (ended) begin
        done_q <= 1'b1;
      end
    end
  end

  // firing orbits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      firing_orbit_q   <= 1'b0;
      countdown_q      <= '0;
      countdown_zero_q <= 1'b0;
    end else begin
      if (decide) begin
        firing_orbit_q <= sequencing && (bunch_zero_s1_q ? firing_orbit_begin && !due_first
            : firing_orbit_q && !due_later);
      end

      if (firing_orbit_begin) begin
        countdown_q      <= period_reload_s1_q;
        countdown_zero_q <= period_one_s1_q;
      end else if (orbit_begin) begin
        countdown_q      <= countdown_q - 1'b1;
        countdown_zero_q <= countdown_q == CAL_PERIOD_W'(1);
      end
    end
  end

  // step, pulse and pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q       <= '0;
      step_next_q  <= StepCountW'(1);
      pulse_q      <= '0;
      pulse_next_q <= CAL_PULSE_W'(1);
      passes_q     <= '0;
    end else begin
      if (command_start || (fire && pulse_last)) begin
        pulse_q      <= '0;
        pulse_next_q <= CAL_PULSE_W'(1);
      end else if (fire) begin
        pulse_q      <= pulse_next_q;
        pulse_next_q <= pulse_next_q + 1'b1;
      end

      if (command_start || (fire && pass_end)) begin
        step_q      <= '0;
        step_next_q <= StepCountW'(1);
      end else if (fire && pulse_last) begin
        step_q      <= step_next_q[CAL_STEP_W-1:0];
        step_next_q <= step_next_q + 1'b1;
      end

      if (command_start) begin
        passes_q <= '0;
      end else if (fire && pass_end && csr_cal_cfg.loop_enable) begin
        passes_q <= passes_q + 1'b1;
      end
    end
  end

  // pending record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q            <= 1'b0;
      record_step_q        <= '0;
      record_pulse_q       <= '0;
      record_before_xing_q <= '0;
    end else begin
      if (fire) begin
        pending_q <= 1'b1;
      end else if (decided) begin
        pending_q <= 1'b0;
      end

      if (fire) begin
        record_step_q        <= step_q;
        record_pulse_q       <= pulse_q;
        record_before_xing_q <= tcd_timing.xing + XING_W'(delay_less_one_s1_q);
      end
    end
  end

  // The record keeps the count of the crossing before its calibration crossing,
  // so the compare runs in the crossing ahead and is ready at the crossing
  // start. A firing with DELAY 1 is forwarded to cover a resync that begins the
  // next crossing in the cycle after the decision.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_next_q <= 1'b0;
    end else if (fire) begin
      target_next_q <= delay_one_s1_q;
    end else begin
      target_next_q <= pending_kept && (tcd_timing.xing == record_before_xing_q);
    end
  end

  // first cycle of the calibration crossing
  assign mark_first = tcd_timing.xing_start && target_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_xing_s1_q <= 1'b0;
      target_open_s1_q <= 1'b0;
    end else begin
      target_xing_s1_q <= mark_first;
      target_open_s1_q <= mark_first && !tcd_timing.l1a;
    end
  end

  // test pulse and counter pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_valid_q      <= 1'b0;
      tp_amplitude_q  <= '0;
      tp_tower_mask_q <= '0;
      events_q        <= '0;
    end else begin
      tp_valid_q <= fire;
      if (fire) begin
        tp_amplitude_q  <= step_cfg_s1_q.amplitude;
        tp_tower_mask_q <= step_cfg_s1_q.tower_mask;
      end

      events_q.fired    <= fire;
      events_q.skipped  <= skip;
      events_q.missed   <= decided && !taken;
      events_q.done     <= ended;
      events_q.read_out <= l1b_cal_outcome.valid && !l1b_cal_outcome.refused;
      events_q.refused  <= l1b_cal_outcome.valid && l1b_cal_outcome.refused;
    end
  end

  assign tp_valid_o                      = tp_valid_q;
  assign tp_amplitude_o                  = tp_amplitude_q;
  assign tp_tower_mask_o                 = tp_tower_mask_q;

  // gt_l1b picks the compare register at a crossing start and the first-cycle
  // register otherwise. The first-cycle register is set only in the cycle
  // after a crossing start, the decision cycle unless a resync begins another
  // crossing there, so every bit towards gt_l1b leaves a register.
  assign cal_l1b_crossing.begins         = target_next_q;
  assign cal_l1b_crossing.open           = target_open_s1_q;
  assign cal_l1b_crossing.word.step      = record_step_q;
  assign cal_l1b_crossing.word.pulse     = record_pulse_q;
  assign cal_l1b_crossing.word.amplitude = tp_amplitude_q;

  assign cal_csr_events                  = events_q;

  logic unused_inputs;
  assign unused_inputs = ^{
    tcd_timing.running,
    tcd_timing.orbit,
    tcd_timing.bc0,
    fc_cal_cmd[FC_L1A],
    fc_cal_cmd[FC_BC0],
    fc_cal_cmd[FC_ECR],
    csr_timing_cfg.capture_phase,
    csr_timing_cfg.bx_offset,
    csr_cal_cfg.zs_mode
  };

  always_comb begin
    cal_csr_status         = '0;
    cal_csr_status.armed   = armed_q;
    cal_csr_status.running = running_q;
    cal_csr_status.done    = done_q;
    cal_csr_status.pending = pending_q;
    cal_csr_status.step    = step_q;
    cal_csr_status.pulse   = pulse_q;
    cal_csr_status.passes  = passes_q;
  end

endmodule
