module gt_evb_slots_fv
  import gt_pkg::*;
  import gt_evb_pkg::*;
#(
    // cycles from the last close of the oldest undecided slot to its decision
    parameter int unsigned DECIDE_BOUND  = 17,
    // cycles from the last pass of a decided slot to its release
    parameter int unsigned RELEASE_BOUND = 2
) (
    input logic                               clk,
    input logic                               resync,
    input gt_readout_cfg_t                    readout_cfg,
    input logic            [   NUM_SLOTS-1:0] slot_timing,
    // a normal event opens the next slot of the ring
    input logic                               open_slot,
    // closes of every link
    input gt_close_t       [   NUM_LINKS-1:0] close,
    input logic            [   NUM_LINKS-1:0] close_valid,
    // builders
    input logic            [NUM_BUILDERS-1:0] pass
);

  localparam int unsigned WaitW = 8;
  localparam int unsigned GapW = 4;
  localparam int unsigned CloseGap = 15;

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;
  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  logic                                              filter_valid;
  logic         [      SLOT_W-1:0]                   filter_slot;
  gt_evb_part_t [NUM_BUILDERS-1:0]                   filter_part;
  logic                                              filter_incomplete;
  logic                                              decide;
  logic         [      SLOT_W-1:0]                   decide_slot;
  logic                                              decide_reject;
  logic         [NUM_BUILDERS-1:0][      SLOT_W-1:0] pass_slot;
  logic         [   NUM_SLOTS-1:0][   NUM_LINKS-1:0] build_closed;
  logic         [   NUM_SLOTS-1:0]                   build_decided;
  logic         [   NUM_SLOTS-1:0]                   build_reject;
  logic         [   NUM_SLOTS-1:0][NUM_BUILDERS-1:0] build_passed;
  logic                                              release_slot;
  gt_decision_t                                      decision;
  logic                                              decision_valid;
  logic                                              decision_timing;
  logic                                              csr_reject;

  gt_evb_slots u_slots (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .tcd_resync             (resync),
      .rin_evb_close          (close),
      .rin_evb_close_valid    (close_valid),
      .slots_filter_valid     (filter_valid),
      .slots_filter_slot      (filter_slot),
      .slots_filter_part      (filter_part),
      .slots_filter_incomplete(filter_incomplete),
      .filter_slots_decide    (decide),
      .filter_slots_slot      (decide_slot),
      .filter_slots_reject    (decide_reject),
      .build_slots_pass       (pass),
      .build_slots_pass_slot  (pass_slot),
      .slots_build_closed     (build_closed),
      .slots_build_decided    (build_decided),
      .slots_build_reject     (build_reject),
      .slots_build_passed     (build_passed),
      .evb_release            (release_slot)
  );

  gt_evb_filter u_filter (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .tcd_resync              (resync),
      .csr_readout_cfg         (readout_cfg),
      .slots_filter_valid      (filter_valid),
      .slots_filter_slot       (filter_slot),
      .slots_filter_part       (filter_part),
      .slots_filter_incomplete (filter_incomplete),
      .bcast_filter_timing     (slot_timing),
      .filter_slots_decide     (decide),
      .filter_slots_slot       (decide_slot),
      .filter_slots_reject     (decide_reject),
      .build_out_decision      (decision),
      .build_out_decision_valid(decision_valid),
      .build_out_timing        (decision_timing),
      .out_build_decision_pop  (1'b0),
      .evb_csr_reject          (csr_reject)
  );

  // slots held from their broadcast to their release, as the ring gives them
  logic [SLOT_W-1:0] head_q;
  logic [SLOT_W:0] count_q;
  logic [NUM_SLOTS-1:0] held_q;
  logic [NUM_SLOTS-1:0][NUM_LINKS-1:0] closed_q;
  logic [NUM_SLOTS-1:0] decided_q;
  logic [NUM_SLOTS-1:0][NUM_BUILDERS-1:0] passed_q;
  logic [SLOT_W-1:0] decide_next_q;
  logic [SLOT_W:0] decided_count_q;
  logic [NUM_BUILDERS-1:0][SLOT_W:0] passed_count_q;
  logic [NUM_BUILDERS-1:0][SLOT_W-1:0] builder_slot_q;
  logic [SLOT_W-1:0] open_index;

  assign open_index = head_q + SLOT_W'(count_q);
  assign pass_slot  = builder_slot_q;

  // each link closes a held slot once, and closes with data come one packet apart
  logic [NUM_LINKS-1:0][GapW-1:0] gap_q;

  always @(posedge clk) begin
    if (rst_n) begin
      assume (!open_slot || (!resync && count_q < (SLOT_W + 1)'(NUM_SLOTS)));
      for (int link = 0; link < NUM_LINKS; link++) begin
        assume (!close_valid[link] || (held_q[close[link].slot]
                                       && !closed_q[close[link].slot][link]));
        assume (!close_valid[link] || close[link].status != CLOSE_OK
                || gap_q[link] == GapW'(CloseGap));
      end
      // builders pass their slots in ring order, once each is decided
      for (int builder = 0; builder < NUM_BUILDERS; builder++) begin
        assume (!pass[builder] || (!resync && build_decided[builder_slot_q[builder]]
                                   && !build_passed[builder_slot_q[builder]][builder]
                                   && held_q[builder_slot_q[builder]]));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (!rst_n) begin
        gap_q[link] <= GapW'(CloseGap);
      end else if (close_valid[link] && close[link].status == CLOSE_OK) begin
        gap_q[link] <= '0;
      end else if (gap_q[link] != GapW'(CloseGap)) begin
        gap_q[link] <= gap_q[link] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || resync) begin
      head_q          <= '0;
      count_q         <= '0;
      held_q          <= '0;
      closed_q        <= '0;
      decided_q       <= '0;
      passed_q        <= '0;
      decide_next_q   <= '0;
      builder_slot_q  <= '0;
      decided_count_q <= '0;
      passed_count_q  <= '0;
    end else begin
      decided_count_q <= decided_count_q + (SLOT_W + 1)'(decide) - (SLOT_W + 1)'(release_slot);
      for (int builder = 0; builder < NUM_BUILDERS; builder++) begin
        passed_count_q[builder] <= passed_count_q[builder] + (SLOT_W + 1)'(pass[builder])
            - (SLOT_W + 1)'(release_slot);
      end
      if (release_slot) begin
        head_q            <= head_q + 1'b1;
        held_q[head_q]    <= 1'b0;
        closed_q[head_q]  <= '0;
        decided_q[head_q] <= 1'b0;
        passed_q[head_q]  <= '0;
      end
      count_q <= count_q + (SLOT_W + 1)'(open_slot) - (SLOT_W + 1)'(release_slot);
      if (open_slot) begin
        held_q[open_index] <= 1'b1;
      end
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (close_valid[link]) begin
          closed_q[close[link].slot][link] <= 1'b1;
        end
      end
      if (decide) begin
        decided_q[decide_slot] <= 1'b1;
        decide_next_q <= decide_next_q + 1'b1;
      end
      for (int builder = 0; builder < NUM_BUILDERS; builder++) begin
        if (pass[builder]) begin
          passed_q[builder_slot_q[builder]][builder] <= 1'b1;
          builder_slot_q[builder] <= builder_slot_q[builder] + 1'b1;
        end
      end
    end
  end

  // waits for the decision of the oldest undecided slot and for a release
  logic decide_due;
  logic release_due;
  logic [WaitW-1:0] decide_wait_q;
  logic [WaitW-1:0] release_wait_q;

  assign decide_due = held_q[decide_next_q] && !decided_q[decide_next_q]
      && (&closed_q[decide_next_q]) && !decide;
  assign release_due = count_q != '0 && decided_q[head_q] && (&passed_q[head_q]) && !release_slot;

  logic resync_q;

  always_ff @(posedge clk) begin
    resync_q <= rst_n && resync;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || resync) begin
      decide_wait_q  <= '0;
      release_wait_q <= '0;
    end else begin
      decide_wait_q  <= decide_due ? decide_wait_q + 1'b1 : '0;
      release_wait_q <= release_due ? release_wait_q + 1'b1 : '0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // a decision only for the oldest undecided slot, once every link has closed it
      assert (!decide || (decide_slot == decide_next_q && held_q[decide_slot]
                          && (&closed_q[decide_slot]) && !decided_q[decide_slot]));
      // release of the oldest slot, closed everywhere, decided and passed by every builder
      assert (!release_slot || (count_q != '0 && (&closed_q[head_q]) && decided_q[head_q]
                                && (&passed_q[head_q])));
      // progress within the stated bounds
      assert (decide_wait_q < WaitW'(DECIDE_BOUND));
      assert (release_wait_q < WaitW'(RELEASE_BOUND));
      cover (decide_wait_q == WaitW'(DECIDE_BOUND - 1));
      cover (release_slot && count_q == (SLOT_W + 1)'(2));
      // a release registered before a resync meets it, but never follows it
      assert (!(resync_q && release_slot));
      cover (resync && release_slot);
    end
  end

  // Lemmas for k-induction. Closes with data wait in the per-link hold and
  // the per-builder adder before they count in the slot table.
  logic [SLOT_W-1:0] releasing;
  logic releasing_valid;
  logic [NUM_SLOTS-1:0][SLOT_W:0] position;
  logic [SLOT_W:0] fired_span;
  logic [SLOT_W:0] decided_span;
  logic [7:0] stage_valid;
  logic [7:0][SLOT_W-1:0] stage_slot;
  logic [3:0] in_pipe;

  assign releasing = u_slots.release_head_q - 1'b1;
  assign releasing_valid = u_slots.release_q;
  assign decided_span = decided_count_q;
  assign fired_span = decided_count_q + (SLOT_W + 1)'(in_pipe);

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_position
    assign position[slot] = (SLOT_W + 1)'(SLOT_W'(SLOT_W'(slot) - head_q));
  end

  // filter pipeline, oldest stage first
  assign stage_valid = {
    u_slots.fire_q,
    u_filter.valid_s2,
    u_filter.valid_s3,
    u_filter.valid_s4,
    u_filter.valid_s5,
    u_filter.valid_s6,
    u_filter.valid_s7,
    1'b0
  };
  assign stage_slot = {
    u_slots.fire_slot_q,
    u_filter.slot_s2,
    u_filter.slot_s3,
    u_filter.slot_s4,
    u_filter.slot_s5,
    u_filter.slot_s6,
    u_filter.slot_s7,
    3'd0
  };

  always_comb begin
    in_pipe = '0;
    for (int stage = 0; stage < 8; stage++) begin
      in_pipe = in_pipe + 4'(stage_valid[stage]);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (count_q <= (SLOT_W + 1)'(NUM_SLOTS));
      assert (u_slots.release_head_q == head_q + SLOT_W'(releasing_valid));
      assert (!releasing_valid || (count_q != '0 && decided_q[head_q] && (&passed_q[head_q])));
      assert (decided_span <= count_q && fired_span <= count_q);
      assert (u_slots.filter_head_q == head_q + SLOT_W'(fired_span));
      assert (decide_next_q == head_q + SLOT_W'(decided_span));
      for (int builder = 0; builder < NUM_BUILDERS; builder++) begin
        assert (builder_slot_q[builder] == head_q + SLOT_W'(passed_count_q[builder]));
        assert (passed_count_q[builder] <= decided_span);
      end

      // pipeline stages hold consecutive slots, oldest at the back
      for (int stage = 1; stage < 8; stage++) begin
        int older;
        older = 0;
        for (int earlier = 1; earlier < stage; earlier++) begin
          older += int'(stage_valid[earlier]);
        end
        assert (!stage_valid[stage] || stage_slot[stage] == decide_next_q + SLOT_W'(older));
      end

      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        assert (held_q[slot] == (position[slot] < count_q));
        assert (held_q[slot] || (closed_q[slot] == '0 && !decided_q[slot] && passed_q[slot] == '0));
        assert (!decided_q[slot] || &closed_q[slot]);
        assert (decided_q[slot] == (position[slot] < decided_span));
        for (int builder = 0; builder < NUM_BUILDERS; builder++) begin
          assert (passed_q[slot][builder] == (position[slot] < passed_count_q[builder]));
        end
        if (1) begin
          // the slot table agrees, except for the slot that it has just released
          logic stale;
          stale = releasing_valid && SLOT_W'(slot) == head_q;
          assert (u_slots.decided_q[slot] == (decided_q[slot] && !stale));
          assert (u_slots.passed_q[slot] == (stale ? '0 : passed_q[slot]));
          assert (u_slots.fired_q[slot] == (position[slot] < fired_span && !stale));
          assert (!(u_slots.fired_q[slot]) || &u_slots.closed_q[slot]);
          for (int link = 0; link < NUM_LINKS; link++) begin
            logic in_hold;
            logic in_add;
            in_hold = u_slots.hold_valid_q[link] && u_slots.hold_q[link].slot == SLOT_W'(slot);
            in_add = u_slots.add_valid_q[link/LINKS_PER_BUILDER]
                && u_slots.add_link_q[link/LINKS_PER_BUILDER] == TOWER_INDEX_W'(link % LINKS_PER_BUILDER)
                && u_slots.add_hold_q[link/LINKS_PER_BUILDER].slot == SLOT_W'(slot);
            assert (stale ? (!u_slots.closed_q[slot][link] && !in_hold && !in_add)
                          : (closed_q[slot][link] == (u_slots.closed_q[slot][link] || in_hold || in_add)));
            assert (32'(u_slots.closed_q[slot][link]) + 32'(in_hold) + 32'(in_add) <= 1);
            assert (!((in_hold || in_add) && SLOT_W'(slot) == decide_next_q)
                    || decide_wait_q <= WaitW'(gap_q[link]));
          end
        end
      end

      // A waiting close is drained after at most one close of each lower link,
      // which cannot close again while it waits.
      for (int link = 0; link < NUM_LINKS; link++) begin
        int served;
        served = 0;
        for (int lower = link - link % LINKS_PER_BUILDER; lower < link; lower++) begin
          served += int'(!u_slots.hold_valid_q[lower] && 32'(gap_q[lower]) <= 32'(gap_q[link]) + 7);
        end
        assert (!u_slots.hold_valid_q[link] || 32'(gap_q[link]) <= served);
        assert (!u_slots.hold_valid_q[link] || gap_q[link] <= GapW'(7));
        assert (!(u_slots.add_valid_q[link/LINKS_PER_BUILDER]
                  && u_slots.add_link_q[link/LINKS_PER_BUILDER]
                     == TOWER_INDEX_W'(link % LINKS_PER_BUILDER))
                || (gap_q[link] <= GapW'(8) && !u_slots.hold_valid_q[link]));
      end

      // progress of the oldest undecided slot through the filter pipeline
      for (int stage = 1; stage < 8; stage++) begin
        assert (!(decide_due && stage_valid[stage] && stage_slot[stage] == decide_next_q)
                || decide_wait_q <= WaitW'(10 + 7 - stage));
      end
      assert (!(decide_due && !u_slots.fired_q[decide_next_q]) || decide_wait_q <= WaitW'(9));
      assert (!release_due || release_wait_q == '0 || releasing_valid || release_slot);
    end
  end

endmodule
