module gt_l1b_flags_fv
  import gt_pkg::*;
  import gt_l1b_pkg::*;
#(
    // 0 proves the property, 1 covers
    parameter int unsigned CHECK = 0
) (
    input logic                                clk,
    // timing receiver and configuration
    input logic             [        FC_W-1:0] fc_cmd,
    input logic                                fc_strobe,
    input gt_timing_cfg_t                      timing_cfg,
    input gt_throttle_cfg_t                    throttle_cfg,
    input gt_readout_cfg_t                     readout_cfg,
    input gt_inject_t                          inject,
    // throttle inputs, any value the units can give
    input logic             [        SLOT_W:0] open_slots,
    input logic             [L1A_FIFO_PTR_W:0] fifo_count,
    input logic                                lost,
    input logic                                runs_full,
    input logic             [   BLOCK_PTR_W:0] occupancy,
    // trigger path records
    input gt_prim_t                            prim,
    input logic                                prim_valid,
    input gt_sums_t                            sums,
    input logic                                sums_valid,
    input gt_srflags_t                         srflags,
    input logic                                srflags_valid,
    // calibration crossing
    input gt_cal_crossing_t                    cal_crossing,
    // event builder
    input logic                                release_slot,
    input logic                                desc_pop
);

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;
  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  gt_timing_t timing;
  gt_throttle_e throttle;
  gt_throttle_e throttle_next;
  logic apply;
  logic running;
  logic synced;
  gt_oos_cause_t oos_cause;

  gt_tcd u_tcd (
      .clk                 (clk),
      .rst_n               (rst_n),
      .fc_tcd_cmd          (fc_cmd),
      .fc_tcd_strobe       (fc_strobe),
      .csr_tcd_timing_cfg  (timing_cfg),
      .csr_tcd_throttle_cfg(throttle_cfg),
      .l1b_tcd_open_slots  (open_slots),
      .l1b_tcd_fifo_count  (fifo_count),
      .l1b_tcd_lost        (lost),
      .l1b_tcd_runs_full   (runs_full),
      .evb_tcd_occupancy   (occupancy),
      .tcd_timing          (timing),
      .tcd_throttle        (throttle),
      .tcd_throttle_next   (throttle_next),
      .tcd_csr_apply       (apply),
      .tcd_csr_running     (running),
      .tcd_csr_synced      (synced),
      .tcd_csr_oos_cause   (oos_cause)
  );

  logic                              inject_done;
  gt_slot_bcast_t                    bcast;
  logic                              bcast_valid;
  logic                              timeout;
  logic           [      SLOT_W-1:0] timeout_slot;
  gt_frag_desc_t                     desc;
  logic                              desc_valid;
  logic           [        SLOT_W:0] l1b_open_slots;
  logic           [L1A_FIFO_PTR_W:0] l1b_fifo_count;
  logic                              l1b_lost;
  logic                              l1b_runs_full;
  gt_l1b_events_t                    csr_events;
  logic           [     EVENT_W-1:0] next_event;

  gt_cal_outcome_t cal_outcome;

  gt_l1b u_l1b (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tcd_timing          (timing),
      .tcd_throttle        (throttle),
      .cal_l1b_crossing    (cal_crossing),
      .l1b_cal_outcome     (cal_outcome),
      .csr_readout_cfg     (readout_cfg),
      .csr_inject          (inject),
      .l1b_csr_inject_done (inject_done),
      .tpg_l1b_prim        (prim),
      .tpg_l1b_valid       (prim_valid),
      .tet_l1b_sums        (sums),
      .tet_l1b_valid       (sums_valid),
      .srp_l1b_flags       (srflags),
      .srp_l1b_valid       (srflags_valid),
      .l1b_rin_bcast       (bcast),
      .l1b_rin_bcast_valid (bcast_valid),
      .l1b_rin_timeout     (timeout),
      .l1b_rin_timeout_slot(timeout_slot),
      .evb_l1b_release     (release_slot),
      .l1b_evb_desc        (desc),
      .l1b_evb_desc_valid  (desc_valid),
      .evb_l1b_desc_pop    (desc_pop),
      .l1b_tcd_open_slots  (l1b_open_slots),
      .l1b_tcd_fifo_count  (l1b_fifo_count),
      .l1b_tcd_lost        (l1b_lost),
      .l1b_tcd_runs_full   (l1b_runs_full),
      .l1b_csr_events      (csr_events),
      .l1b_csr_next_event  (next_event)
  );

  // flags committed since the allocation of each slot, from the slot ring's ports
  logic [NUM_SLOTS-1:0] flagged_q;
  logic [NUM_SLOTS-1:0] flagged;

  always_comb begin
    flagged = flagged_q;
    if (u_l1b.events_slots_flags_valid) begin
      flagged[u_l1b.events_slots_flags_slot] = 1'b1;
    end
    if (u_l1b.events_slots_alloc) begin
      flagged[u_l1b.slots_events_slot] = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flagged_q <= '0;
    end else begin
      flagged_q <= flagged;
    end
  end

  // every condition of a broadcast but the flags-ready guard
  logic [SLOT_W-1:0] bcast_slot;
  logic bcast_due;

  assign bcast_slot = u_l1b.u_slots.bcast_slot;
  assign bcast_due = !u_l1b.events_slots_flush
      && (u_l1b.u_slots.bcast_count_q < u_l1b.u_slots.open_count_q)
      && u_l1b.u_slots.bcast_phase
      && (u_l1b.u_slots.table_q[bcast_slot].xing != timing.xing);

  // unit state named by the lemmas and covers
  localparam int unsigned PendingCountW = PENDING_PTR_W + 1;

  logic out_of_sync;
  logic [PHASE_W-1:0] phase;
  logic committing;
  logic [PENDING_PTR_W-1:0] pending_head;
  logic [PendingCountW-1:0] pending_count;

  assign out_of_sync = u_tcd.u_throttle.state_q == THROTTLE_OUT_OF_SYNC;
  assign phase = u_tcd.phase_q;
  assign committing = phase >= PHASE_W'(2) && phase <= PHASE_W'(5);
  assign pending_head = u_l1b.u_events.pending_head_q;
  assign pending_count = u_l1b.u_events.pending_count_q;

  function automatic logic held(logic [SLOT_W-1:0] slot);
    return (SLOT_W + 1)'(SLOT_W'(slot - u_l1b.u_slots.head_q)) < u_l1b.u_slots.open_count_q;
  endfunction

  if (CHECK == 0) begin : g_prove
    always @(posedge clk) begin
      if (rst_n) begin
        // the flags of a slot are committed before its broadcast is due
        assert (!bcast_due || flagged_q[bcast_slot]);
        // so the guard never holds a broadcast back
        assert (!bcast_due || u_l1b.u_slots.flags_ready_q[bcast_slot]);
      end
    end
  end

  if (CHECK == 1) begin : g_cover
    always @(posedge clk) begin
      if (rst_n) begin
        // a broadcast in the first cycle that allows it, and one of a later slot
        cover (u_l1b.u_slots.bcast_fire && phase == BCAST_PHASE);
        cover (bcast_valid && bcast.slot != '0);
        // an L1A with resync while slots are held
        cover (u_l1b.events_slots_alloc && u_l1b.events_slots_flush
               && u_l1b.u_slots.open_count_q != '0);
        // L1As of misplaced strobes queued behind a normal one
        cover (out_of_sync && pending_count == PendingCountW'(2)
               && u_l1b.u_events.pending_q[pending_head].event_type == EVENT_NORMAL);
      end
    end
  end

  // Lemmas for k-induction. Normal L1As come only at a crossing start, with
  // no out-of-sync since the last resync, and the record of a crossing is
  // looked up in its fourth cycle, so the L1A of a crossing is committed by
  // its fifth cycle, which is before the next crossing can broadcast.
  if (CHECK == 0) begin : g_lemmas
    always @(posedge clk) begin
      if (rst_n) begin
        // timing unit
        assert (u_tcd.running_q || (phase == '0 && !timing.xing_start && !timing.l1a));
        assert (!u_tcd.running_q || timing.xing_start == (phase == PHASE_W'(1)));
        assert (!timing.resync || timing.xing_start);
        assert (!timing.l1a || timing.xing_start || out_of_sync);
        assert (out_of_sync == u_tcd.u_throttle.oos_q);
        // read of the record in the second cycle of a crossing, lookup in the fourth
        assert (phase != PHASE_W'(2) || u_l1b.u_lbuf.read_armed_q);
        assert (phase != PHASE_W'(3) || u_l1b.u_lbuf.decode_q);
        assert (phase != PHASE_W'(4) || u_l1b.u_lbuf.lbuf_events_lookup_new);
        assert (phase != PHASE_W'(3) || u_l1b.u_lbuf.decode_xing_q == timing.xing);
        assert (phase != PHASE_W'(4) || u_l1b.u_lbuf.lbuf_events_lookup.xing == timing.xing);
        // pending L1As
        assert (pending_count <= PendingCountW'(PENDING_DEPTH));
        assert (u_l1b.u_events.pending_tail_q == PENDING_PTR_W'(pending_head
                                                                + PENDING_PTR_W'(pending_count)));
        assert (out_of_sync || timing.resync || pending_count == '0
                || (pending_count == PendingCountW'(1) && committing
                    && u_l1b.u_events.pending_q[pending_head].xing == timing.xing
                    && (phase != PHASE_W'(5) || u_l1b.u_events.pending_seen_q[pending_head])));
        // slot ring
        assert (u_l1b.u_slots.open_count_q <= (SLOT_W + 1)'(NUM_SLOTS));
        assert (u_l1b.u_slots.flags_ready_q == flagged_q);
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          assert (!(held(SLOT_W'(slot)) && !flagged_q[slot] && !timing.resync) ||
                  (u_l1b.u_slots.table_q[slot].xing == timing.xing && committing && pending_count !=
                   '0 && u_l1b.u_events.pending_q[pending_head].event_type == EVENT_NORMAL &&
                   u_l1b.u_events.pending_q[pending_head].slot == SLOT_W'(slot) &&
                   u_l1b.u_events.pending_q[pending_head].xing == timing.xing &&
                   (phase != PHASE_W'(5) || u_l1b.u_events.pending_seen_q[pending_head])));
        end
      end
    end
  end

endmodule
