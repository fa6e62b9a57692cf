module gt_evb_slots_chk
  import gt_pkg::*;
  import gt_evb_pkg::*;
// verilator lint_off UNUSEDSIGNAL
// a checker reads only the fields that it checks
(
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           tcd_resync,
    input gt_close_t    [   NUM_LINKS-1:0]                rin_evb_close,
    input logic         [   NUM_LINKS-1:0]                rin_evb_close_valid,
    input logic         [   NUM_LINKS-1:0]                hold_valid_q,
    input logic         [   NUM_LINKS-1:0]                drain_pick,
    input logic         [NUM_BUILDERS-1:0]                add_valid_q,
    input gt_evb_hold_t [NUM_BUILDERS-1:0]                add_hold_q,
    input logic                                           release_now,
    input logic         [      SLOT_W-1:0]                release_head_q,
    input logic         [   NUM_SLOTS-1:0][NUM_LINKS-1:0] closed_q,
    input logic                                           fire,
    input logic         [      SLOT_W-1:0]                filter_head_q,
    input logic                                           filter_slots_decide,
    input logic         [      SLOT_W-1:0]                filter_slots_slot,
    input logic         [NUM_BUILDERS-1:0]                build_slots_pass,
    input logic         [NUM_BUILDERS-1:0][   SLOT_W-1:0] build_slots_pass_slot,
    input logic                                           evb_release
);
  // verilator lint_on UNUSEDSIGNAL

  // the first edge can come at time zero, before the inputs are driven
  bit started_q;
  always_ff @(posedge clk) started_q <= 1'b1;

  // slot life as seen at the ports of the slot table
  logic [NUM_SLOTS-1:0] fired_q;
  logic [NUM_SLOTS-1:0] decided_q;
  logic [NUM_SLOTS-1:0][NUM_BUILDERS-1:0] passed_q;
  logic [SLOT_W-1:0] decide_next_q;
  logic [SLOT_W-1:0] release_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fired_q        <= '0;
      decided_q      <= '0;
      passed_q       <= '0;
      decide_next_q  <= '0;
      release_next_q <= '0;
    end else if (tcd_resync) begin
      fired_q        <= '0;
      decided_q      <= '0;
      passed_q       <= '0;
      decide_next_q  <= '0;
      release_next_q <= '0;
    end else begin
      if (fire) begin
        fired_q[filter_head_q] <= 1'b1;
      end
      if (filter_slots_decide) begin
        decided_q[filter_slots_slot] <= 1'b1;
        decide_next_q <= decide_next_q + 1'b1;
      end
      for (int builder = 0; builder < NUM_BUILDERS; builder++) begin
        if (build_slots_pass[builder]) begin
          passed_q[build_slots_pass_slot[builder]][builder] <= 1'b1;
        end
      end
      if (evb_release) begin
        fired_q[release_next_q] <= 1'b0;
        decided_q[release_next_q] <= 1'b0;
        passed_q[release_next_q] <= '0;
        release_next_q <= release_next_q + 1'b1;
      end
    end
  end

  control_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> !$isunknown(
      {rin_evb_close_valid, fire, filter_slots_decide, build_slots_pass, evb_release}
  ));

  // closes
  logic close_twice;
  logic pass_wrong;
  logic release_collision;

  always_comb begin
    close_twice = 1'b0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (rin_evb_close_valid[link] && closed_q[rin_evb_close[link].slot][link]) begin
        close_twice = 1'b1;
      end
    end
    release_collision = 1'b0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (release_now && !tcd_resync && ((rin_evb_close_valid[link] &&
          rin_evb_close[link].slot == release_head_q) ||
          (add_valid_q[link/LINKS_PER_BUILDER] &&
          add_hold_q[link/LINKS_PER_BUILDER].slot == release_head_q))) begin
        release_collision = 1'b1;
      end
    end
    pass_wrong = 1'b0;
    for (int builder = 0; builder < NUM_BUILDERS; builder++) begin
      if (build_slots_pass[builder] && (passed_q[build_slots_pass_slot[builder]][builder] ||
          !decided_q[build_slots_pass_slot[builder]])) begin
        pass_wrong = 1'b1;
      end
    end
  end

  close_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) !close_twice)
  else $error("a link closed a slot twice");

  // a close that meets a resync is dropped with the slots it names
  close_dropped_in_resync_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      tcd_resync |=> hold_valid_q == '0 && add_valid_q == '0)
  else $error("close of a resync cycle kept");

  // A close with an error carries no sums and bypasses the hold, so it may
  // follow a waiting close of its link at once.
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_hold_free
    hold_free_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(rin_evb_close_valid[link] && rin_evb_close[link].status == CLOSE_OK
          && hold_valid_q[link] && !drain_pick[link]))
    else $error("close with data while the link's previous close waits for its adder");
  end

  // filter
  decide_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      filter_slots_decide |-> filter_slots_slot == decide_next_q)
  else $error("decision out of slot order");

  decide_fired_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      filter_slots_decide |-> fired_q[filter_slots_slot] && !decided_q[filter_slots_slot])
  else $error("decision of a slot that is not closed on every link, or decided twice");

  fire_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> !fired_q[filter_head_q])
  else $error("slot sent to the filter twice");

  // builders
  pass_decided_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) !pass_wrong)
  else $error("builder passed a slot twice or before its decision");

  // release
  release_decided_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      evb_release |-> decided_q[release_next_q] && (&passed_q[release_next_q]))
  else
    $error(
        "release of slot %0d before its decision or before every builder passed it", release_next_q
    );

  release_alone_a :
  assert property (@(posedge clk) disable iff (!rst_n) !release_collision)
  else $error("close or sum into the slot being released");

  // Closes of every link as they arrive, and the waits for a decision and a
  // release. The bounds are those that the formal proof of the slot table
  // and the filter gives.
  localparam int unsigned DecideBound = 17;
  localparam int unsigned ReleaseBound = 2;

  logic [NUM_SLOTS-1:0][NUM_LINKS-1:0] link_closed_q;
  logic [7:0] decide_wait_q;
  logic [7:0] release_wait_q;
  logic decide_due;
  logic release_due;

  assign decide_due = (&link_closed_q[decide_next_q]) && !decided_q[decide_next_q]
      && !filter_slots_decide;
  assign release_due = decided_q[release_next_q] && (&passed_q[release_next_q]) && !evb_release;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_closed_q  <= '0;
      decide_wait_q  <= '0;
      release_wait_q <= '0;
    end else if (tcd_resync) begin
      link_closed_q  <= '0;
      decide_wait_q  <= '0;
      release_wait_q <= '0;
    end else begin
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (rin_evb_close_valid[link]) begin
          link_closed_q[rin_evb_close[link].slot][link] <= 1'b1;
        end
      end
      if (evb_release) begin
        link_closed_q[release_next_q] <= '0;
      end
      decide_wait_q  <= decide_due ? decide_wait_q + 1'b1 : '0;
      release_wait_q <= release_due ? release_wait_q + 1'b1 : '0;
    end
  end

  decide_all_closed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      filter_slots_decide |-> &link_closed_q[filter_slots_slot])
  else $error("decision of slot %0d before every link closed it", filter_slots_slot);

  release_all_closed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      evb_release |-> &link_closed_q[release_next_q])
  else $error("release of slot %0d before every link closed it", release_next_q);

  decide_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) decide_wait_q < 8'(DecideBound))
  else $error("slot %0d closed everywhere but undecided too long", decide_next_q);

  release_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) release_wait_q < 8'(ReleaseBound))
  else $error("slot %0d decided and passed but not released", release_next_q);

  // a release can share its cycle with a resync, which the receivers give
  // priority, but never the cycle after it
  release_after_resync_a :
  assert property (@(posedge clk) disable iff (!rst_n) tcd_resync |=> !evb_release)
  else $error("release in the cycle after a resync");

endmodule

bind gt_evb_slots gt_evb_slots_chk u_gt_evb_slots_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .tcd_resync           (tcd_resync),
    .rin_evb_close        (rin_evb_close),
    .rin_evb_close_valid  (rin_evb_close_valid),
    .hold_valid_q         (hold_valid_q),
    .drain_pick           (drain_pick),
    .add_valid_q          (add_valid_q),
    .add_hold_q           (add_hold_q),
    .release_now          (release_now),
    .release_head_q       (release_head_q),
    .closed_q             (closed_q),
    .fire                 (fire),
    .filter_head_q        (filter_head_q),
    .filter_slots_decide  (filter_slots_decide),
    .filter_slots_slot    (filter_slots_slot),
    .build_slots_pass     (build_slots_pass),
    .build_slots_pass_slot(build_slots_pass_slot),
    .evb_release          (evb_release)
);
