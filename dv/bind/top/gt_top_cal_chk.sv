module gt_top_cal_chk
  import gt_pkg::*;
// verilator lint_off UNUSEDSIGNAL
// a checker reads only the fields that it checks
(
    input logic             clk,
    input logic             rst_n,
    input gt_timing_t       tcd_timing,
    input gt_cal_crossing_t cal_l1b_crossing,
    input gt_cal_outcome_t  l1b_cal_outcome,
    input gt_cal_events_t   cal_csr_events
);
  // verilator lint_on UNUSEDSIGNAL

  // The sequencer decides a calibration crossing in the cycle after its start and pulses a
  // missed pulse one cycle later. The latency buffer pulses its outcome in the cycle after the
  // L1A that it marked, which is one of the first two cycles of the crossing. Both must agree
  // in every calibration crossing.
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic target_start;
  logic target_start_q;
  logic target_start_q2;
  logic outcome_q;

  assign target_start = tcd_timing.xing_start && cal_l1b_crossing.begins;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_start_q  <= 1'b0;
      target_start_q2 <= 1'b0;
      outcome_q       <= 1'b0;
    end else begin
      target_start_q  <= target_start;
      target_start_q2 <= target_start_q;
      outcome_q       <= l1b_cal_outcome.valid;
    end
  end

  cal_agree_a :
  assert property (target_start_q2 |-> cal_csr_events.missed
                   != (outcome_q || l1b_cal_outcome.valid))
  else $error("sequencer and latency buffer disagree on the L1A of a calibration crossing");

  cal_single_event_a :
  assert property (target_start_q2 |-> !(outcome_q && l1b_cal_outcome.valid))
  else $error("two calibration events in one calibration crossing");

  cal_outcome_window_a :
  assert property (l1b_cal_outcome.valid |-> target_start_q || target_start_q2)
  else $error("calibration event outside the first two cycles of a calibration crossing");

  cal_missed_window_a :
  assert property (cal_csr_events.missed |-> target_start_q2)
  else $error("missed pulse away from the decision of a calibration crossing");

endmodule

bind gt_top gt_top_cal_chk u_gt_top_cal_chk (
    .clk             (clk),
    .rst_n           (rst_sync_n),
    .tcd_timing      (tcd_timing),
    .cal_l1b_crossing(cal_l1b_crossing),
    .l1b_cal_outcome (l1b_cal_outcome),
    .cal_csr_events  (cal_csr_events)
);
