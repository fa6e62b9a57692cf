module gt_cal_chk
  import gt_pkg::*;
// verilator lint_off UNUSEDSIGNAL
// a checker reads only the fields that it checks
(
    input logic                        clk,
    input logic                        rst_n,
    input gt_timing_t                  tcd_timing,
    input logic                        fc_cal_strobe,
    input logic             [FC_W-1:0] fc_cal_cmd,
    input gt_cal_cfg_t                 csr_cal_cfg,
    input logic                        csr_cal_start,
    input logic                        csr_cal_stop,
    input gt_cal_crossing_t            cal_l1b_crossing,
    input gt_cal_status_t              cal_csr_status,
    input gt_cal_events_t              cal_csr_events,
    input logic                        tp_valid_o
);
  // verilator lint_on UNUSEDSIGNAL

  localparam logic [PHASE_W-1:0] DecidePhase = PHASE_W'(2);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // the first edge can come at time zero, before the inputs are driven
  bit started_q;
  always_ff @(posedge clk) started_q <= 1'b1;

  // A resync strobe at phase 2 at the ports is in the port register in the
  // decision cycle and cuts the crossing short, so nothing is decided there but
  // a pending calibration crossing.
  logic decision_cycle;
  logic strobe_resync;
  logic decide;
  assign decision_cycle = tcd_timing.phase == DecidePhase;
  assign strobe_resync = fc_cal_strobe && fc_cal_cmd[FC_RESYNC];
  assign decide = decision_cycle && !strobe_resync;

  // the mark as gt_l1b picks it
  logic mark;
  assign mark = tcd_timing.xing_start ? cal_l1b_crossing.begins : cal_l1b_crossing.open;

  // previous cycle
  logic                    decide_q;
  logic                    bunch_zero_q;
  logic [      XING_W-1:0] xing_q;
  logic [ CAL_DELAY_W-1:0] delay_q;
  logic [CAL_PERIOD_W-1:0] period_q;
  logic                    running_q;
  logic                    xing_start_q;

  always_ff @(posedge clk) begin
    decide_q     <= decide;
    bunch_zero_q <= tcd_timing.bunch == '0;
    xing_q       <= tcd_timing.xing;
    delay_q      <= csr_cal_cfg.delay;
    period_q     <= csr_cal_cfg.period;
    running_q    <= cal_csr_status.running;
    xing_start_q <= tcd_timing.xing_start;
  end

  // commands as software gave them, taken a cycle late because a command acts
  // at the first decision after its pulse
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
  logic start_q;
  logic stop_q;
  logic sync;

  assign sync = tcd_timing.ecr || tcd_timing.resync;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q               <= SEQ_IDLE;
      sync_before_q       <= 1'b0;
      stopped_q           <= 1'b0;
      armed_at_decision_q <= 1'b0;
      start_q             <= 1'b0;
      stop_q              <= 1'b0;
    end else begin
      start_q <= csr_cal_start;
      stop_q  <= csr_cal_stop;
      if (stop_q) begin
        seq_q <= SEQ_IDLE;
      end else if (start_q) begin
        seq_q <= sync ? SEQ_ORBIT : SEQ_SYNC;
      end else if (seq_q == SEQ_SYNC && sync) begin
        seq_q <= SEQ_ORBIT;
      end else if (seq_q == SEQ_ORBIT && sync_before_q && armed_at_decision_q && decide
                   && tcd_timing.bunch == '0) begin
        seq_q <= SEQ_LIVE;
      end
      // the start crossing comes after the decision that took the start
      if (csr_cal_start) begin
        armed_at_decision_q <= 1'b0;
      end else if (decide) begin
        armed_at_decision_q <= 1'b1;
      end
      if (tcd_timing.xing_start) begin
        sync_before_q <= seq_q == SEQ_ORBIT && !start_q && !stop_q;
      end
      if (stop_q) begin
        stopped_q <= 1'b1;
      end else if (start_q) begin
        stopped_q <= 1'b0;
      end
    end
  end

  // firing orbits counted up from the start crossing
  logic [CAL_PERIOD_W-1:0] orbit_index_q;
  logic [CAL_PERIOD_W-1:0] orbit_period_q;
  logic                    fired_in_orbit_q;
  logic                    orbit_decided;
  logic                    start_now;
  logic                    period_reached;
  logic                    firing_orbit;
  logic [CAL_PERIOD_W-1:0] period_eff;

  assign period_eff = (period_q == '0) ? CAL_PERIOD_W'(1) : period_q;
  assign orbit_decided = decide_q && bunch_zero_q;
  assign start_now = orbit_decided && !running_q && cal_csr_status.running;
  assign period_reached = (CAL_PERIOD_W + 1)'(orbit_index_q) + 1'b1
      >= (CAL_PERIOD_W + 1)'(orbit_period_q);
  assign firing_orbit = orbit_decided ? start_now || (running_q && period_reached)
      : orbit_index_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      orbit_index_q    <= '0;
      orbit_period_q   <= CAL_PERIOD_W'(1);
      fired_in_orbit_q <= 1'b0;
    end else begin
      if (start_now || (orbit_decided && running_q && period_reached)) begin
        orbit_index_q  <= '0;
        orbit_period_q <= period_eff;
      end else if (orbit_decided && running_q) begin
        orbit_index_q <= orbit_index_q + 1'b1;
      end
      if (orbit_decided) begin
        fired_in_orbit_q <= tp_valid_o;
      end else if (tp_valid_o) begin
        fired_in_orbit_q <= 1'b1;
      end
    end
  end

  // Firings not yet decided. A missed pulse belongs to a record older than a
  // firing in the same cycle, and a firing with DELAY 1 can meet its own
  // calibration crossing in the cycle of the pulse.
  logic [       1:0] outstanding_q;
  logic [       1:0] outstanding_in;
  logic [       1:0] outstanding_now;
  logic [XING_W-1:0] target_q;
  logic [XING_W-1:0] target_now;
  logic              marked_l1a;
  logic              marked_q;

  assign marked_l1a = mark && tcd_timing.l1a;
  assign outstanding_in = outstanding_q - 2'(cal_csr_events.missed) + 2'(tp_valid_o);
  assign outstanding_now = outstanding_in - 2'(marked_l1a);
  assign target_now = tp_valid_o ? xing_q + XING_W'((delay_q == '0) ? CAL_DELAY_W'(1) : delay_q)
      : target_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      target_q      <= '0;
      marked_q      <= 1'b0;
    end else begin
      outstanding_q <= outstanding_now;
      target_q      <= target_now;
      if (marked_l1a) begin
        marked_q <= 1'b1;
      end else if (tcd_timing.xing_start) begin
        marked_q <= 1'b0;
      end
    end
  end

  // counter pulses of the current crossing, which end one cycle after its start
  gt_cal_events_t seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= '0;
    end else if (xing_start_q) begin
      seen_q <= cal_csr_events;
    end else begin
      seen_q <= seen_q | cal_csr_events;
    end
  end

  // pending record
  single_pending_a :
  assert property (outstanding_q <= 2'd1 && outstanding_in <= 2'd1)
  else $error("more than one calibration crossing pending");

  missed_record_a :
  assert property (cal_csr_events.missed |-> outstanding_q == 2'd1)
  else $error("missed pulse without a pending calibration crossing");

  pending_status_a :
  assert property (started_q |-> outstanding_now == 2'(cal_csr_status.pending)
                   || (cal_csr_status.pending && (marked_q || marked_l1a)))
  else $error("pending status disagrees with the firings not yet decided");

  // calibration mark
  open_after_start_a :
  assert property (cal_l1b_crossing.open |-> xing_start_q && (tcd_timing.xing_start || decision_cycle))
  else $error("calibration crossing open outside the cycle after its start");

  mark_record_a :
  assert property (mark |-> cal_csr_status.pending && outstanding_in == 2'd1)
  else $error("calibration mark without a pending record");

  mark_crossing_a :
  assert property (mark |-> tcd_timing.xing == target_now)
  else $error("calibration mark away from the firing crossing plus DELAY");

  mark_window_a :
  assert property (mark |-> tcd_timing.xing_start || decision_cycle)
  else $error("calibration mark after the phase-3 decision");

  mark_once_a :
  assert property (mark && !tcd_timing.xing_start |-> !marked_q)
  else $error("calibration mark after the crossing's first L1A");

  // test pulse
  tp_one_cycle_a :
  assert property (tp_valid_o |=> !tp_valid_o)
  else $error("test pulse longer than one cycle");

  tp_phase_a :
  assert property (tp_valid_o |-> $past(decide && tcd_timing.bunch == csr_cal_cfg.fire_bunch))
  else $error("test pulse away from phase 4 of the FIRE_BUNCH crossing");

  tp_orbit_a :
  assert property (tp_valid_o |-> firing_orbit && (orbit_decided || !fired_in_orbit_q))
  else $error("test pulse outside a firing orbit or twice in one");

  tp_cut_a :
  assert property (tp_valid_o |-> !$past(strobe_resync))
  else $error("test pulse after a decision cycle cut short by a resync strobe");

  tp_running_a :
  assert property (tp_valid_o |-> cal_csr_status.running && seq_q == SEQ_LIVE && !stopped_q)
  else $error("test pulse while stopped or before the start crossing");

  // a start or stop acts only at a decision that no resync strobe cut short
  armed_decided_a :
  assert property (started_q && $changed(cal_csr_status.armed) |-> $past(decide))
  else $error("armed state changed away from a decision");

  running_start_a :
  assert property ($rose(cal_csr_status.running) |-> $past(decide))
  else $error("sequence started away from a decision");

  // counter pulses, at most one of each per crossing
  fired_once_a :
  assert property (cal_csr_events.fired && !xing_start_q |-> !seen_q.fired)
  else $error("two firings in one crossing");

  skipped_once_a :
  assert property (cal_csr_events.skipped && !xing_start_q |-> !seen_q.skipped)
  else $error("two skipped firings in one crossing");

  missed_once_a :
  assert property (cal_csr_events.missed && !xing_start_q |-> !seen_q.missed)
  else $error("two missed pulses in one crossing");

  done_once_a :
  assert property (cal_csr_events.done && !xing_start_q |-> !seen_q.done)
  else $error("two done pulses in one crossing");

  fired_skipped_a :
  assert property (!(cal_csr_events.fired && cal_csr_events.skipped))
  else $error("firing both fired and skipped");

  fired_pulse_a :
  assert property (cal_csr_events.fired == tp_valid_o)
  else $error("fired pulse without the test pulse");

endmodule

bind gt_cal gt_cal_chk u_gt_cal_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .tcd_timing      (tcd_timing),
    .fc_cal_strobe   (fc_cal_strobe),
    .fc_cal_cmd      (fc_cal_cmd),
    .csr_cal_cfg     (csr_cal_cfg),
    .csr_cal_start   (csr_cal_start),
    .csr_cal_stop    (csr_cal_stop),
    .cal_l1b_crossing(cal_l1b_crossing),
    .cal_csr_status  (cal_csr_status),
    .cal_csr_events  (cal_csr_events),
    .tp_valid_o      (tp_valid_o)
);
