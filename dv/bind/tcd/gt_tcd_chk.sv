module gt_tcd_chk
  import gt_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic          [FC_W-1:0] fc_tcd_cmd,
    input logic                     fc_tcd_strobe,
    input gt_timing_t               tcd_timing,
    input gt_throttle_e             tcd_throttle,
    input gt_throttle_e             tcd_throttle_next,
    input logic                     tcd_csr_apply,
    input gt_oos_cause_t            tcd_csr_oos_cause,
    input logic                     l1b_tcd_lost,
    input logic                     l1b_tcd_runs_full
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // the first edge can come at time zero, before the inputs are driven
  bit started_q;
  always_ff @(posedge clk) started_q <= 1'b1;

  running_sticky_a :
  assert property (started_q && $past(tcd_timing.running) |-> tcd_timing.running)
  else $error("timing stopped running");

  start_phase_a :
  assert property (tcd_timing.xing_start |-> tcd_timing.running && (tcd_timing.phase == PHASE_W'(1)))
  else $error("crossing start away from phase 1");

  phase_advance_a :
  assert property (started_q && $past(
      tcd_timing.running
  ) && !tcd_timing.xing_start |-> tcd_timing.phase == PHASE_W'($past(
      tcd_timing.phase
  ) + 1'b1))
  else $error("phase did not advance");

  counts_hold_a :
  assert property (started_q && !tcd_timing.xing_start |-> $stable(
      {tcd_timing.bunch, tcd_timing.orbit, tcd_timing.xing}
  ))
  else $error("counts changed inside a crossing");

  xing_count_a :
  assert property (tcd_timing.xing_start && $past(
      tcd_timing.running
  ) |-> tcd_timing.xing == XING_W'($past(
      tcd_timing.xing
  ) + 1'b1))
  else $error("crossing count skipped");

  bunch_count_a :
  assert property (tcd_timing.xing_start && (tcd_timing.bunch != '0)
                   |-> tcd_timing.bunch == BUNCH_W'($past(
      tcd_timing.bunch
  ) + 1'b1))
  else $error("bunch count jumped");

  orbit_count_a :
  assert property (tcd_timing.xing_start && $past(
      tcd_timing.running
  ) |-> tcd_timing.orbit == $past(
      tcd_timing.orbit
  ) + ORBIT_W'(tcd_timing.bunch == '0))
  else $error("orbit count not following the bunch count");

  commands_a :
  assert property ((tcd_timing.bc0 || tcd_timing.resync) |-> tcd_timing.xing_start)
  else $error("bc0 or resync outside a crossing start");

  commands_running_a :
  assert property ((tcd_timing.l1a || tcd_timing.ecr) |-> tcd_timing.running)
  else $error("command before the first strobe");

  bc0_bunch_a :
  assert property (tcd_timing.bc0 |-> tcd_timing.bunch == '0)
  else $error("bc0 crossing with a nonzero bunch count");

  // the apply leads the BC0 crossing start of the broadcast by one cycle
  apply_then_bc0_a :
  assert property (tcd_csr_apply |=> tcd_timing.bc0 && tcd_timing.xing_start)
  else $error("apply without a BC0 crossing start after it");

  bc0_after_apply_a :
  assert property (started_q && tcd_timing.bc0 |-> $past(tcd_csr_apply))
  else $error("BC0 crossing start without an apply before it");

  throttle_next_a :
  assert property (started_q |=> tcd_throttle == $past(tcd_throttle_next))
  else $error("throttle state differs from the next state of the cycle before");

  throttle_code_a :
  assert property (tcd_throttle inside {THROTTLE_READY, THROTTLE_WARNING, THROTTLE_BUSY,
                                        THROTTLE_FULL, THROTTLE_OUT_OF_SYNC})
  else $error("throttle code out of range");

  oos_throttle_a :
  assert property ((|tcd_csr_oos_cause) |-> tcd_throttle == THROTTLE_OUT_OF_SYNC)
  else $error("out-of-sync cause without the out-of-sync state");

  // Losses and out-of-sync causes since the last resync strobe. A loss shows
  // two cycles after its L1A strobe, so one within two cycles of a resync
  // belongs to an L1A before it. A cause shows one cycle late on its port.
  logic resync_strobe;
  logic resync_strobe_q;
  logic lost_pending;
  logic lost_pending_q;
  logic oos_pending;
  logic oos_pending_q;
  logic sticky;

  assign resync_strobe = fc_tcd_strobe && fc_tcd_cmd[FC_RESYNC];
  assign lost_pending = (l1b_tcd_lost && !resync_strobe_q && !resync_strobe)
      || (lost_pending_q && !resync_strobe);
  assign oos_pending = (|tcd_csr_oos_cause) || (oos_pending_q && !resync_strobe_q);
  assign sticky = tcd_throttle == THROTTLE_FULL || tcd_throttle == THROTTLE_OUT_OF_SYNC;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resync_strobe_q <= 1'b0;
      lost_pending_q  <= 1'b0;
      oos_pending_q   <= 1'b0;
    end else begin
      resync_strobe_q <= resync_strobe;
      lost_pending_q  <= lost_pending;
      oos_pending_q   <= oos_pending;
    end
  end

  logic runs_full_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      runs_full_q <= 1'b0;
    end else begin
      runs_full_q <= l1b_tcd_runs_full;
    end
  end

  // a loss of the sequence in progress or a run queue at its limit is FULL in the next cycle,
  // whatever the levels
  full_at_once_a :
  assert property ((l1b_tcd_lost && !resync_strobe_q && !resync_strobe) || l1b_tcd_runs_full
                   |=> tcd_throttle inside {THROTTLE_FULL, THROTTLE_OUT_OF_SYNC})
  else $error("lost L1A or full run queue without the full state");

  // a full run queue alone may let FULL go when it drains
  full_holds_a :
  assert property (sticky && !resync_strobe && !runs_full_q |=> sticky)
  else $error("FULL or OUT_OF_SYNC left without a resync");

  oos_holds_a :
  assert property (tcd_throttle == THROTTLE_OUT_OF_SYNC && !resync_strobe
                   |=> tcd_throttle == THROTTLE_OUT_OF_SYNC)
  else $error("OUT_OF_SYNC left without a resync");

  lost_full_a :
  assert property (lost_pending_q |-> sticky)
  else $error("throttle below FULL with a lost L1A since the last resync");

  oos_shown_a :
  assert property (oos_pending |-> tcd_throttle == THROTTLE_OUT_OF_SYNC)
  else $error("throttle not OUT_OF_SYNC after an out-of-sync cause");

  // FULL needs a loss since the last resync or a run queue at its limit
  full_cause_a :
  assert property (tcd_throttle == THROTTLE_FULL |-> lost_pending_q || runs_full_q)
  else $error("throttle FULL without a lost L1A since the last resync or a full run queue");

  oos_cause_a :
  assert property (tcd_throttle == THROTTLE_OUT_OF_SYNC |-> oos_pending)
  else $error("throttle OUT_OF_SYNC without a cause since the last resync");

endmodule

bind gt_tcd gt_tcd_chk u_gt_tcd_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .fc_tcd_cmd       (fc_tcd_cmd),
    .fc_tcd_strobe    (fc_tcd_strobe),
    .tcd_timing       (tcd_timing),
    .tcd_throttle     (tcd_throttle),
    .tcd_throttle_next(tcd_throttle_next),
    .tcd_csr_apply    (tcd_csr_apply),
    .tcd_csr_oos_cause(tcd_csr_oos_cause),
    .l1b_tcd_lost     (l1b_tcd_lost),
    .l1b_tcd_runs_full(l1b_tcd_runs_full)
);
