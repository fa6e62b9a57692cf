module gt_fifo_sync_chk #(
    parameter  int DEPTH  = 16,
    localparam int CountW = $clog2(DEPTH + 1)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              push,
    input logic              full,
    input logic              pop,
    input logic              empty,
    input logic [CountW-1:0] count
);

  // the first edge can come at time zero, before the inputs are driven
  bit started_q;
  always_ff @(posedge clk) started_q <= 1'b1;

  push_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> !$isunknown({push, pop}));

  push_not_full_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && push |-> !full)
  else $error("push into a full fifo");

  pop_not_empty_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && pop |-> !empty)
  else $error("pop from an empty fifo");

  count_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> count <= CountW'(DEPTH));

  empty_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && !empty |-> count != '0);

endmodule

bind gt_fifo_sync gt_fifo_sync_chk #(
    .DEPTH(DEPTH)
) u_gt_fifo_sync_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .full (full),
    .pop  (pop),
    .empty(empty),
    .count(count)
);
