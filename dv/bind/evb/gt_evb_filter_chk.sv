module gt_evb_filter_chk (
    input logic clk,
    input logic rst_n,
    input logic tcd_resync,
    input logic valid_s7,
    input logic queue_full
);

  // the first edge can come at time zero, before the inputs are driven
  bit started_q;
  always_ff @(posedge clk) started_q <= 1'b1;

  decision_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && valid_s7 && !tcd_resync |-> !queue_full)
  else $error("decision queue overflow");

endmodule

bind gt_evb_filter gt_evb_filter_chk u_gt_evb_filter_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .tcd_resync(tcd_resync),
    .valid_s7  (valid_s7),
    .queue_full(queue_full)
);
