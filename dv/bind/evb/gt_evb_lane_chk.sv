module gt_evb_lane_chk
  import gt_evb_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    build_lane_clear,
    input logic                    fetch2_q,
    input logic [LANE_COUNT_W-1:0] count_q,
    input logic [             1:0] pack_lane_pop
);

  // the first edge can come at time zero, before the inputs are driven
  bit started_q;
  always_ff @(posedge clk) started_q <= 1'b1;

  pop_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> !$isunknown(
      {fetch2_q, pack_lane_pop}
  ));

  pop_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (LANE_COUNT_W + 1)'(pack_lane_pop) <= (LANE_COUNT_W + 1)'(count_q))
  else $error("entry taken from an empty lane buffer");

  push_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch2_q && !build_lane_clear |-> count_q < LANE_COUNT_W'(LANE_DEPTH) ||
      pack_lane_pop != '0)
  else $error("lane buffer overflow");

endmodule

bind gt_evb_lane gt_evb_lane_chk u_gt_evb_lane_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .build_lane_clear(build_lane_clear),
    .fetch2_q        (fetch2_q),
    .count_q         (count_q),
    .pack_lane_pop   (pack_lane_pop)
);
