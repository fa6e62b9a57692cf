module gt_rin_slots_chk
  import gt_pkg::*;
  import gt_rin_pkg::*;
// verilator lint_off UNUSEDSIGNAL
// a checker reads only the fields that it checks
(
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic                                                   tcd_resync,
    input gt_rin_slot_e   [NUM_SLOTS-1:0]                         state_q,
    input gt_close_e      [NUM_SLOTS-1:0]                         status_q,
    input logic           [NUM_SLOTS-1:0]                         pending_q,
    input logic                                                   target_valid_q,
    input logic           [   SLOT_W-1:0]                         target_slot_q,
    input logic           [NUM_SLOTS-1:0]                         chosen,
    input logic           [NUM_SLOTS-1:0]                         close_set,
    input gt_close_e      [NUM_SLOTS-1:0]                         close_status,
    input logic           [NUM_SLOTS-1:0]                         drained,
    input logic           [NUM_SLOTS-1:0]                         slots_kill,
    input logic           [NUM_SLOTS-1:0]                         zs_in_flight,
    input logic                                                   zs_retire_valid,
    input gt_rin_retire_t                                         zs_retire,
    input logic           [NUM_SLOTS-1:0][CHANNELS_PER_TOWER-1:0] kept_mask_q,
    input logic           [NUM_SLOTS-1:0][CHANNELS_PER_TOWER-1:0] late_mask_q
);
  // verilator lint_on UNUSEDSIGNAL

  // the first edge can come at time zero, before the inputs are driven
  bit started_q;
  always_ff @(posedge clk) started_q <= 1'b1;

  logic [NUM_SLOTS-1:0] pending_ok;
  logic [NUM_SLOTS-1:0] filling;
  logic [NUM_SLOTS-1:0] ended;
  logic [NUM_SLOTS-1:0] deciding;
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    assign pending_ok[slot] = pending_q[slot] && status_q[slot] == CLOSE_OK;
    assign filling[slot] = state_q[slot] == SLOT_FILLING;
    assign ended[slot] = state_q[slot] == SLOT_ENDED;
    assign deciding[slot] = filling[slot] || ended[slot];

    pending_closed_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        started_q && pending_q[slot] |-> state_q[slot] == SLOT_CLOSED)
    else $error("close pending for a slot that is not closed");

    in_flight_deciding_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        started_q && zs_in_flight[slot] |-> deciding[slot])
    else $error("decision in flight for a slot that is not filling or ended");

    // an ended slot closes normally and only once its decisions have retired
    ended_close_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        started_q && ended[slot] && close_set[slot] |->
        close_status[slot] == CLOSE_OK && !zs_in_flight[slot])
    else $error("ended slot closed early or with an error");

    ended_progress_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        started_q && ended[slot] |-> ##[0:RETIRE_STAGE] (close_set[slot] || tcd_resync))
    else $error("ended slot waited longer than the decision pipeline");

    kill_filling_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        started_q && slots_kill[slot] |-> filling[slot] && close_set[slot] &&
        close_status[slot] != CLOSE_OK)
    else $error("decisions dropped for a slot that does not close early");

    bad_close_empty_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        started_q && state_q[slot] == SLOT_CLOSED && status_q[slot] != CLOSE_OK |->
        kept_mask_q[slot] == '0 && late_mask_q[slot] == '0)
    else $error("slot closed without data holds a kept or late mask");
  end

  // no decision is written to a slot that has left the filling states
  retire_deciding_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && zs_retire_valid |-> deciding[zs_retire.slot])
  else $error("decision retired into a slot that is not filling or ended");

  // the sums register holds the packet of the one ended slot
  one_ended_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> $onehot0(ended))
  else $error("two slots wait for decisions at once");

  drain_own_retire_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && |drained && zs_retire_valid |-> drained[zs_retire.slot])
  else $error("slot drained while another packet's decision retires");

  retire_not_beside_ended_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && zs_retire_valid |-> (ended & ~(NUM_SLOTS'(1) << zs_retire.slot)) == '0)
  else $error("decision of one packet retires while another packet waits");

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
    .clk            (clk),
    .rst_n          (rst_n),
    .tcd_resync     (tcd_resync),
    .state_q        (state_q),
    .status_q       (status_q),
    .pending_q      (pending_q),
    .target_valid_q (target_valid_q),
    .target_slot_q  (target_slot_q),
    .chosen         (chosen),
    .close_set      (close_set),
    .close_status   (close_status),
    .drained        (drained),
    .slots_kill     (slots_kill),
    .zs_in_flight   (zs_in_flight),
    .zs_retire_valid(zs_retire_valid),
    .zs_retire      (zs_retire),
    .kept_mask_q    (kept_mask_q),
    .late_mask_q    (late_mask_q)
);
