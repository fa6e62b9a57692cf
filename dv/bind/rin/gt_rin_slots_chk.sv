module gt_rin_slots_chk
  import gt_pkg::*;
  import gt_rin_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input gt_rin_slot_e [NUM_SLOTS-1:0] state_q,
    input gt_close_e    [NUM_SLOTS-1:0] status_q,
    input logic         [NUM_SLOTS-1:0] pending_q,
    input logic                         target_valid_q,
    input logic         [   SLOT_W-1:0] target_slot_q,
    input logic         [NUM_SLOTS-1:0] chosen,
    input logic         [NUM_SLOTS-1:0] close_set
);

  // the first edge can come at time zero, before the inputs are driven
  bit started_q;
  always_ff @(posedge clk) started_q <= 1'b1;

  logic [NUM_SLOTS-1:0] pending_ok;
  logic [NUM_SLOTS-1:0] filling;
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    assign pending_ok[slot] = pending_q[slot] && status_q[slot] == CLOSE_OK;
    assign filling[slot] = state_q[slot] == SLOT_FILLING;

    pending_closed_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        started_q && pending_q[slot] |-> state_q[slot] == SLOT_CLOSED)
    else $error("close pending for a slot that is not closed");
  end

  target_filling_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      target_valid_q |-> state_q[target_slot_q] == SLOT_FILLING)
  else $error("packet in progress without its filling slot");

  one_filling_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> $onehot0(filling))
  else $error("two slots filling at once");

  // the sums of a close with data are held in one register
  one_ok_pending_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> $onehot0(pending_ok))
  else $error("two closes with data pending at once");

  one_match_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> $onehot0(chosen));

  match_not_closed_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> (chosen & close_set) == '0 ||
      $onehot(
      chosen & close_set
  ));

endmodule

bind gt_rin_slots gt_rin_slots_chk u_gt_rin_slots_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .state_q       (state_q),
    .status_q      (status_q),
    .pending_q     (pending_q),
    .target_valid_q(target_valid_q),
    .target_slot_q (target_slot_q),
    .chosen        (chosen),
    .close_set     (close_set)
);
