module gt_srp_lookup_chk
  import gt_pkg::*;
  import gt_srp_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   class_lookup_valid,
    input logic                   lookup_read,
    input logic                   head_due,
    input logic                   head_late,
    input logic [ XING_INDEX_W:0] write_ptr_q,
    input logic [ XING_INDEX_W:0] head_ptr_q,
    input logic [SENT_TIME_W-1:0] head_age,
    input logic [SENT_TIME_W-1:0] due_age_q
);

  logic [XING_INDEX_W:0] count;
  assign count = write_ptr_q - head_ptr_q;

  // the first edge can come at time zero, before the inputs are driven
  bit started_q;
  always_ff @(posedge clk) started_q <= 1'b1;

  // Crossings are at least 8 cycles apart and the deadline is at most 15
  // crossings, so the ring never holds more than 16.
  no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      class_lookup_valid |-> count < (XING_INDEX_W + 1)'(XING_RING_DEPTH))
  else $error("crossing ring overflow");

  count_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q |-> count <= (XING_INDEX_W + 1)'(XING_RING_DEPTH));

  due_or_late_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(head_due && head_late));

  // the prepared due time stands for the age compare
  due_is_age_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      count != '0 |-> head_due == (head_age == due_age_q))
  else $error("crossing due at the wrong age");

  lookup_is_due_a :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_read == head_due);

  // An overdue head is dropped at once, one per cycle, so no age comes near
  // the wrap of the cycle stamp, whatever the deadline was before.
  localparam int unsigned MaxDueAge = CYCLES_PER_XING * (2 ** DEADLINE_W - 1) + 2;

  no_stale_head_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      count != '0 |-> int'(head_age) <= MaxDueAge + XING_RING_DEPTH)
  else $error("crossing waits past any deadline");

  late_dropped_a :
  assert property (@(posedge clk) disable iff (!rst_n) head_late |=> head_ptr_q == $past(
      head_ptr_q
  ) + 1'b1);

endmodule

bind gt_srp_lookup gt_srp_lookup_chk u_gt_srp_lookup_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .class_lookup_valid(class_lookup_valid),
    .lookup_read       (lookup_read),
    .head_due          (head_due),
    .head_late         (head_late),
    .write_ptr_q       (write_ptr_q),
    .head_ptr_q        (head_ptr_q),
    .head_age          (head_age),
    .due_age_q         (due_age_q)
);
