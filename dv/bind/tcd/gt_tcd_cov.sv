module gt_tcd_cov
  import gt_pkg::*;
// verilator lint_off UNUSEDSIGNAL
// a cover module reads only the fields that its points watch
(
    input logic                     clk,
    input logic                     rst_n,
    input logic          [FC_W-1:0] fc_tcd_cmd,
    input logic                     fc_tcd_strobe,
    input logic                     l1b_tcd_lost,
    input gt_timing_t               tcd_timing,
    input gt_throttle_e             tcd_throttle,
    input gt_oos_cause_t            tcd_csr_oos_cause
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  gt_throttle_e previous_q;
  logic         resync_strobe;
  logic         resync_strobe_q;

  assign resync_strobe = fc_tcd_strobe && fc_tcd_cmd[FC_RESYNC];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_q      <= THROTTLE_READY;
      resync_strobe_q <= 1'b0;
    end else begin
      previous_q      <= tcd_throttle;
      resync_strobe_q <= resync_strobe;
    end
  end

  // throttle states
  c_throttle_ready :
  cover property (tcd_throttle == THROTTLE_READY);
  c_throttle_warning :
  cover property (tcd_throttle == THROTTLE_WARNING);
  c_throttle_busy :
  cover property (tcd_throttle == THROTTLE_BUSY);
  c_throttle_full :
  cover property (tcd_throttle == THROTTLE_FULL);
  c_throttle_out_of_sync :
  cover property (tcd_throttle == THROTTLE_OUT_OF_SYNC);

  // throttle transitions
  c_throttle_ready_to_warning :
  cover property (previous_q == THROTTLE_READY && tcd_throttle == THROTTLE_WARNING);
  c_throttle_warning_to_ready :
  cover property (previous_q == THROTTLE_WARNING && tcd_throttle == THROTTLE_READY);
  c_throttle_warning_to_busy :
  cover property (previous_q == THROTTLE_WARNING && tcd_throttle == THROTTLE_BUSY);
  c_throttle_busy_to_warning :
  cover property (previous_q == THROTTLE_BUSY && tcd_throttle == THROTTLE_WARNING);
  c_throttle_busy_to_full :
  cover property (previous_q == THROTTLE_BUSY && tcd_throttle == THROTTLE_FULL);
  c_throttle_full_to_ready :
  cover property (previous_q == THROTTLE_FULL && tcd_throttle == THROTTLE_READY);
  c_throttle_ready_to_out_of_sync :
  cover property (previous_q == THROTTLE_READY && tcd_throttle == THROTTLE_OUT_OF_SYNC);
  c_throttle_full_to_out_of_sync :
  cover property (previous_q == THROTTLE_FULL && tcd_throttle == THROTTLE_OUT_OF_SYNC);
  c_throttle_out_of_sync_to_ready :
  cover property (previous_q == THROTTLE_OUT_OF_SYNC && tcd_throttle == THROTTLE_READY);

  // fast commands and out-of-sync causes
  c_l1a_in_resync_crossing :
  cover property (tcd_timing.l1a && tcd_timing.resync);
  c_bc0_early :
  cover property (tcd_csr_oos_cause.bc0_early);
  c_bc0_missing :
  cover property (tcd_csr_oos_cause.bc0_missing);
  c_strobe_phase :
  cover property (tcd_csr_oos_cause.strobe_phase);
  c_strobe_missing :
  cover property (tcd_csr_oos_cause.strobe_missing);

  // Losses reported in a resync strobe cycle or the cycle after. They belong
  // to L1As before the resync, because an L1A of the resync strobe is never lost.
  c_lost_reported_in_resync :
  cover property (l1b_tcd_lost && resync_strobe);
  c_lost_reported_after_resync :
  cover property (l1b_tcd_lost && resync_strobe_q && !resync_strobe);

endmodule

bind gt_tcd gt_tcd_cov u_gt_tcd_cov (
    .clk              (clk),
    .rst_n            (rst_n),
    .fc_tcd_cmd       (fc_tcd_cmd),
    .fc_tcd_strobe    (fc_tcd_strobe),
    .l1b_tcd_lost     (l1b_tcd_lost),
    .tcd_timing       (tcd_timing),
    .tcd_throttle     (tcd_throttle),
    .tcd_csr_oos_cause(tcd_csr_oos_cause)
);
