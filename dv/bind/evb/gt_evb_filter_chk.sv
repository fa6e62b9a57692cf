module gt_evb_filter_chk
  import gt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic tcd_resync,
    input logic valid_s7,
    input logic queue_full,
    input logic [NUM_SLOTS-1:0] bcast_filter_calibration,
    input logic filter_slots_decide,
    input logic [SLOT_W-1:0] filter_slots_slot,
    input logic filter_slots_reject
);

  // the first edge can come at time zero, before the inputs are driven
  bit started_q;
  always_ff @(posedge clk) started_q <= 1'b1;

  decision_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && valid_s7 && !tcd_resync |-> !queue_full)
  else $error("decision queue overflow");

  calibration_never_rejected_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      filter_slots_decide && bcast_filter_calibration[filter_slots_slot] |-> !filter_slots_reject)
  else $error("calibration event of slot %0d rejected", filter_slots_slot);

endmodule

bind gt_evb_filter gt_evb_filter_chk u_gt_evb_filter_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .tcd_resync              (tcd_resync),
    .valid_s7                (valid_s7),
    .queue_full              (queue_full),
    .bcast_filter_calibration(bcast_filter_calibration),
    .filter_slots_decide     (filter_slots_decide),
    .filter_slots_slot       (filter_slots_slot),
    .filter_slots_reject     (filter_slots_reject)
);
