module gt_lrx_chk
  import gt_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          tl_lrx_valid,
    input gt_link_rec_t  lrx_bxa_rec,
    input logic          lrx_bxa_rec_valid,
    input logic          lrx_csr_locked,
    input gt_tl_events_t lrx_csr_events
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  bit started_q;
  always_ff @(posedge clk) started_q <= 1'b1;

  // a record needs a valid word two cycles earlier
  record_after_word_a :
  assert property (started_q && lrx_bxa_rec_valid |-> $past(tl_lrx_valid, 2))
  else $error("record without a word two cycles earlier");

  record_held_a :
  assert property (started_q && !lrx_bxa_rec_valid |-> $stable(lrx_bxa_rec))
  else $error("record changed without valid");

  bad_frame_record_a :
  assert property (lrx_csr_events.bad_frame |-> lrx_bxa_rec_valid && lrx_bxa_rec.error)
  else $error("bad frame counted without an error record");

  lock_lost_record_a :
  assert property (lrx_csr_events.lock_lost
                   |-> lrx_csr_events.bad_frame && lrx_bxa_rec.unlocked && !lrx_csr_locked)
  else $error("lock lost without an unlocked record");

  error_zero_strips_a :
  assert property ((lrx_bxa_rec.error || lrx_bxa_rec.unlocked) |-> lrx_bxa_rec.strips == '0)
  else $error("flagged record with strips");

  good_record_locked_a :
  assert property (lrx_bxa_rec_valid && !lrx_bxa_rec.error |-> lrx_csr_locked)
  else $error("good record while unlocked");

  no_mismatch_a :
  assert property (!lrx_csr_events.mismatch)
  else $error("receiver raised a bunch mismatch");

endmodule

bind gt_lrx gt_lrx_chk u_gt_lrx_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .tl_lrx_valid     (tl_lrx_valid),
    .lrx_bxa_rec      (lrx_bxa_rec),
    .lrx_bxa_rec_valid(lrx_bxa_rec_valid),
    .lrx_csr_locked   (lrx_csr_locked),
    .lrx_csr_events   (lrx_csr_events)
);
