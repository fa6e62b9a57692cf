module gt_bxa_chk
  import gt_pkg::*;
(
    input logic                                           clk,
    input logic                                           rst_n,
    input gt_link_rec_t [NUM_LINKS-1:0]                   lrx_bxa_rec,
    input logic         [NUM_LINKS-1:0]                   lrx_bxa_rec_valid,
    input logic                                           bxa_capture,
    input logic         [  PHASE_W-1:0]                   capture_phase,
    input logic                                           bxa_tpg_valid,
    input logic                                           aligned_bc0_tag,
    input logic         [  BUNCH_W-1:0]                   aligned_bunch,
    input logic         [NUM_LINKS-1:0]                   aligned_link_flag,
    input logic         [NUM_LINKS-1:0]                   bxa_csr_mismatch,
    input logic                                           csr_bxa_hist_start,
    input logic                                           hist_start,
    input logic                                           hist_busy,
    input logic                                           hist_done,
    input logic         [NUM_LINKS-1:0]                   hist_no_gap,
    input logic         [NUM_LINKS-1:0]                   hist_out_of_range,
    input logic         [NUM_LINKS-1:0][HIST_INDEX_W-1:0] hist_phase,
    input logic                                           bxa_csr_delay_write,
    input logic                                           bxa_csr_delay_apply
);

  // cycles from the capture that ends a run to its delay write
  localparam int unsigned ResultLatency = 8;
  // cycles from a capture to its aligned crossing
  localparam int unsigned AlignedLatency = 2;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  bit started_q;
  always_ff @(posedge clk) started_q <= 1'b1;

  // a record changes only in the cycle it completes
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    record_held_a :
    assert property (started_q && !lrx_bxa_rec_valid[link] |-> $stable(lrx_bxa_rec[link]))
    else $error("link %0d record changed without its valid", link);
  end

  capture_spacing_a :
  assert property (bxa_capture |=> !bxa_capture [* CYCLES_PER_XING - 1])
  else $error("captures less than a crossing apart");

  aligned_offset_a :
  assert property (started_q |-> bxa_tpg_valid == $past(bxa_capture, AlignedLatency))
  else $error("aligned crossing not two cycles after its capture");

  mismatch_valid_a :
  assert property ((|bxa_csr_mismatch)
                   |-> bxa_tpg_valid && ((bxa_csr_mismatch & ~aligned_link_flag) == '0))
  else $error("mismatch without an aligned crossing or its link flag");

  bc0_tag_bunch_a :
  assert property (bxa_tpg_valid && aligned_bc0_tag |-> aligned_bunch == '0)
  else $error("BC0 tag on a crossing with a nonzero aligned bunch count");

  run_state_a :
  assert property (!(hist_busy && hist_done))
  else $error("histogram busy and done together");

  // After CMD.HIST_START the run in progress is abandoned. Until the new run
  // starts at a BC0, DONE stays clear, BUSY set, the results of the previous
  // run stay as they are and no delays are staged or applied.
  logic abandoned_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abandoned_q <= 1'b0;
    end else if (hist_start) begin
      abandoned_q <= 1'b0;
    end else if (csr_bxa_hist_start) begin
      abandoned_q <= 1'b1;
    end
  end

  abandoned_status_a :
  assert property (abandoned_q |-> hist_busy && !hist_done && !bxa_csr_delay_write
                   && !bxa_csr_delay_apply)
  else $error("abandoned histogram run finished or staged delays");

  abandoned_results_a :
  assert property (abandoned_q |-> $stable(
      hist_phase
  ) && $stable(
      hist_no_gap
  ) && $stable(
      hist_out_of_range
  ))
  else $error("results of the previous histogram run replaced by an abandoned run");

  delay_write_a :
  assert property (bxa_csr_delay_write |-> hist_done ##1 !bxa_csr_delay_write)
  else $error("delay write outside the end of a run");

  // The shadow registers rely on this latency to apply a result that follows
  // the apply of its BC0 within two cycles.
  delay_write_latency_a :
  assert property (bxa_csr_delay_write |-> $past(bxa_capture, ResultLatency))
  else $error("delay write not %0d cycles after the capture that ends the run", ResultLatency);

  delay_apply_a :
  assert property (bxa_csr_delay_apply |-> bxa_csr_delay_write)
  else $error("late apply of the delays without their write");

  // A capture that ends a run and carries the BC0 tag has read the old
  // delays, so applying its result before the next BC0 would report delays
  // that are not in force. Capture phase 0 is left out, because it needs a
  // bunch offset of at least 1 and the tag then never falls on that capture.
  logic aligned_tagged;
  logic capture_nonzero_phase;
  assign aligned_tagged = bxa_tpg_valid && aligned_bc0_tag;
  assign capture_nonzero_phase = bxa_capture && capture_phase != '0;

  late_apply_tag_a :
  assert property (capture_nonzero_phase ##AlignedLatency aligned_tagged
                   |-> ##(ResultLatency - AlignedLatency) !bxa_csr_delay_apply)
  else $error("late apply of the delays after the BC0-tagged crossing of their run's last capture");

endmodule

bind gt_bxa gt_bxa_chk u_gt_bxa_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .lrx_bxa_rec        (lrx_bxa_rec),
    .lrx_bxa_rec_valid  (lrx_bxa_rec_valid),
    .bxa_capture        (bxa_capture),
    .capture_phase      (csr_bxa_timing_cfg.capture_phase),
    .bxa_tpg_valid      (bxa_tpg_valid),
    .aligned_bc0_tag    (bxa_tpg_aligned.bc0_tag),
    .aligned_bunch      (bxa_tpg_aligned.bunch),
    .aligned_link_flag  (bxa_tpg_aligned.link_flag),
    .bxa_csr_mismatch   (bxa_csr_mismatch),
    .csr_bxa_hist_start (csr_bxa_hist_start),
    .hist_start         (hist_start),
    .hist_busy          (bxa_csr_hist_status.busy),
    .hist_done          (bxa_csr_hist_status.done),
    .hist_no_gap        (bxa_csr_hist_status.no_gap),
    .hist_out_of_range  (bxa_csr_hist_status.out_of_range),
    .hist_phase         (bxa_csr_hist_status.phase),
    .bxa_csr_delay_write(bxa_csr_delay_write),
    .bxa_csr_delay_apply(bxa_csr_delay_apply)
);
