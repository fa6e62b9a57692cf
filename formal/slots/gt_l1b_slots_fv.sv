module gt_l1b_slots_fv
  import gt_pkg::*;
  import gt_l1b_pkg::*;
(
    input logic                                  clk,
    // timing, commands and configuration
    input logic            [   PHASE_W-1:0]      phase,
    input logic            [    XING_W-1:0]      xing,
    input logic            [   BUNCH_W-1:0]      bunch,
    input logic                                  resync,
    input gt_readout_cfg_t                       readout_cfg,
    // latency buffer side
    input logic                                  alloc,
    input logic            [   EVENT_W-1:0]      event_number,
    input logic                                  calibration,
    input logic                                  flags_valid,
    input logic            [    SLOT_W-1:0]      flags_slot,
    input logic            [NUM_TOWERS-1:0][1:0] flags,
    // event builder side
    input logic                                  release_slot
);

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;
  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  gt_timing_t timing;
  always_comb begin
    timing        = '0;
    timing.phase  = phase;
    timing.xing   = xing;
    timing.bunch  = bunch;
    timing.resync = resync;
  end

  logic                        free;
  logic           [SLOT_W-1:0] slot;
  gt_slot_bcast_t              bcast;
  logic                        bcast_valid;
  logic                        timeout;
  logic           [SLOT_W-1:0] timeout_slot;
  logic           [  SLOT_W:0] open_count;

  gt_l1b_slots u_slots (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .tcd_timing               (timing),
      .csr_readout_cfg          (readout_cfg),
      .events_slots_flush       (resync),
      .events_slots_alloc       (alloc),
      .events_slots_event_number(event_number),
      .events_slots_calibration (calibration),
      .slots_events_free        (free),
      .slots_events_slot        (slot),
      .events_slots_flags_valid (flags_valid),
      .events_slots_flags_slot  (flags_slot),
      .events_slots_flags       (flags),
      .l1b_rin_bcast            (bcast),
      .l1b_rin_bcast_valid      (bcast_valid),
      .l1b_rin_timeout          (timeout),
      .l1b_rin_timeout_slot     (timeout_slot),
      .evb_l1b_release          (release_slot),
      .slots_open_count         (open_count)
  );

  // ring as the specification states it, slots held from allocation to release
  logic [SLOT_W-1:0] head_q;
  logic [SLOT_W:0] count_q;
  logic [NUM_SLOTS-1:0] held_q;
  logic [NUM_SLOTS-1:0] flagged_q;
  logic [NUM_SLOTS-1:0] sent_q;
  logic [NUM_SLOTS-1:0] timed_q;
  logic [SLOT_W:0] sent_count_q;

  logic [SLOT_W-1:0] head;
  logic [SLOT_W:0] count;
  logic [NUM_SLOTS-1:0] held;
  logic [NUM_SLOTS-1:0] flagged;
  logic [NUM_SLOTS-1:0] sent;
  logic [NUM_SLOTS-1:0] timed;
  logic [SLOT_W:0] sent_count;
  logic [SLOT_W-1:0] alloc_slot;

  // one tracked slot and the event that holds it
  logic [SLOT_W-1:0] tracked_q;
  logic [EVENT_W-1:0] tracked_event_q;
  logic tracked_cal_q;
  gt_readout_cfg_t cfg_q;
  logic [NUM_TOWERS-1:0][1:0] tracked_flags_q;

  always_ff @(posedge clk) tracked_q <= tracked_q;

  // contracts of the neighbours
  always @(posedge clk) begin
    if (rst_n) begin
      // the L1A takes a slot only when one is free
      assume (!alloc || free);
      // flags come once for a held slot, from the record of its event
      assume (!flags_valid || (!resync && held_q[flags_slot] && !flagged_q[flags_slot]));
      // Release of the oldest slot, after its broadcast. A release registered
      // before a resync can meet it, so any release is allowed in that cycle.
      assume (!release_slot || resync || (count_q != '0 && sent_q[head_q]));
    end
  end

  always_comb begin
    head       = head_q;
    count      = count_q;
    held       = held_q;
    flagged    = flagged_q;
    sent       = sent_q;
    timed      = timed_q;
    sent_count = sent_count_q;
    if (resync) begin
      head       = '0;
      count      = '0;
      held       = '0;
      flagged    = '0;
      sent       = '0;
      timed      = '0;
      sent_count = '0;
    end else begin
      if (bcast_valid) begin
        sent[bcast.slot] = 1'b1;
        sent_count = sent_count + 1'b1;
      end
      if (timeout) begin
        timed[timeout_slot] = 1'b1;
      end
      if (flags_valid) begin
        flagged[flags_slot] = 1'b1;
      end
      if (release_slot) begin
        held[head_q]    = 1'b0;
        flagged[head_q] = 1'b0;
        sent[head_q]    = 1'b0;
        timed[head_q]   = 1'b0;
        head            = head_q + 1'b1;
        count           = count - 1'b1;
        sent_count      = sent_count - 1'b1;
      end
    end
    alloc_slot = head + SLOT_W'(count);
    if (alloc) begin
      held[alloc_slot]    = 1'b1;
      flagged[alloc_slot] = 1'b0;
      count = count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q       <= '0;
      count_q      <= '0;
      held_q       <= '0;
      flagged_q    <= '0;
      sent_q       <= '0;
      timed_q      <= '0;
      sent_count_q <= '0;
    end else begin
      head_q       <= head;
      count_q      <= count;
      held_q       <= held;
      flagged_q    <= flagged;
      sent_q       <= sent;
      timed_q      <= timed;
      sent_count_q <= sent_count;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc && alloc_slot == tracked_q) begin
      tracked_event_q <= event_number;
      tracked_cal_q   <= calibration;
    end
    cfg_q <= readout_cfg;
    if (flags_valid && flags_slot == tracked_q) begin
      tracked_flags_q <= flags;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // allocation in ring order, never of a held slot
      assert (free == (resync || count_q < (SLOT_W + 1)'(NUM_SLOTS)));
      assert (!alloc || slot == (resync ? '0 : head_q + SLOT_W'(count_q)));
      assert (open_count == count_q);
      // broadcast once, in ring order, of a held slot whose flags are in
      assert (!bcast_valid || (held_q[bcast.slot] && flagged_q[bcast.slot] && !sent_q[bcast.slot]));
      assert (!bcast_valid || bcast.slot == head_q + SLOT_W'(sent_count_q));
      assert (!(bcast_valid && bcast.slot == tracked_q)
              || (bcast.event_number == tracked_event_q && bcast.flag == tracked_flags_q));
      // a calibration slot opens with its own suppression mode and no channel timing
      assert (!(bcast_valid && bcast.slot == tracked_q) || bcast.calibration == tracked_cal_q);
      assert (!bcast_valid || bcast.zs_mode == (bcast.calibration ? cfg_q.cal_zs_mode
                                                                   : cfg_q.zs_mode));
      assert (!bcast_valid || bcast.time_cfg.mode == (bcast.calibration ? TIME_OFF
                                                                        : cfg_q.time_cfg.mode));
      // time-out once, of a broadcast slot
      assert (!timeout || (sent_q[timeout_slot] && !timed_q[timeout_slot]));
    end
  end

  // reachable cases
  always @(posedge clk) begin
    if (rst_n) begin
      cover (count_q == (SLOT_W + 1)'(NUM_SLOTS) && !free);
      cover (bcast_valid && bcast.slot == tracked_q && head_q != '0);
      cover (timeout && release_slot);
      cover (resync && alloc && count_q != '0);
    end
  end

  // Lemmas on the slot table state, which make the properties inductive.
  logic [SLOT_W:0] timed_count;
  always_comb begin
    timed_count = '0;
    for (int index = 0; index < NUM_SLOTS; index++) begin
      timed_count = timed_count + (SLOT_W + 1)'(timed_q[index]);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (u_slots.head_q == head_q);
      assert (u_slots.bcast_count_q == sent_count_q + (SLOT_W + 1)'(bcast_valid));
      assert (u_slots.timed_count_q == timed_count + (SLOT_W + 1)'(timeout));
      assert (count_q <= (SLOT_W + 1)'(NUM_SLOTS));
      assert (sent_count_q <= count_q);
      assert (timed_count <= sent_count_q);
      for (int index = 0; index < NUM_SLOTS; index++) begin
        assert (held_q[index] == ((SLOT_W + 1)'(SLOT_W'(SLOT_W'(index) - head_q)) < count_q));
        assert (sent_q[index] == ((SLOT_W + 1)'(SLOT_W'(SLOT_W'(index) - head_q)) < sent_count_q));
        assert (timed_q[index] == ((SLOT_W + 1)'(SLOT_W'(SLOT_W'(index) - head_q)) < timed_count));
        assert (!held_q[index] || u_slots.flags_ready_q[index] == flagged_q[index]);
        assert (!sent_q[index] || flagged_q[index]);
        assert (!flagged_q[index] || held_q[index]);
      end
      assert (!held_q[tracked_q] || u_slots.table_q[tracked_q].event_number == tracked_event_q);
      assert (!held_q[tracked_q] || u_slots.table_q[tracked_q].calibration == tracked_cal_q);
      assert (!flagged_q[tracked_q] || u_slots.table_q[tracked_q].flag == tracked_flags_q);
      assert (!(bcast_valid && bcast.slot == tracked_q) || held_q[tracked_q]);
    end
  end

endmodule
