module gt_l1b_slots
  import gt_pkg::*;
  import gt_l1b_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  gt_timing_t                            tcd_timing,
    input  gt_readout_cfg_t                       csr_readout_cfg,
    // allocation by a normal L1A, after the resync of the same cycle
    input  logic                                  events_slots_flush,
    input  logic                                  events_slots_alloc,
    input  logic            [   EVENT_W-1:0]      events_slots_event_number,
    input  logic                                  events_slots_calibration,
    output logic                                  slots_events_free,
    output logic            [    SLOT_W-1:0]      slots_events_slot,
    // flags of the decoded record
    input  logic                                  events_slots_flags_valid,
    input  logic            [    SLOT_W-1:0]      events_slots_flags_slot,
    input  logic            [NUM_TOWERS-1:0][1:0] events_slots_flags,
    // readout inputs and event builder
    output gt_slot_bcast_t                        l1b_rin_bcast,
    output logic                                  l1b_rin_bcast_valid,
    output logic                                  l1b_rin_timeout,
    output logic            [    SLOT_W-1:0]      l1b_rin_timeout_slot,
    input  logic                                  evb_l1b_release,
    output logic            [      SLOT_W:0]      slots_open_count
);

  gt_l1b_slot_t [NUM_SLOTS-1:0] table_q;
  logic [NUM_SLOTS-1:0] flags_ready_q;

  logic [SLOT_W-1:0] head_q;
  logic [SLOT_W:0] open_count_q;
  logic [SLOT_W:0] bcast_count_q;
  logic [SLOT_W:0] timed_count_q;

  logic release_slot;
  logic [SLOT_W-1:0] bcast_slot;
  logic bcast_phase;
  logic bcast_fire;
  logic [SLOT_W-1:0] timeout_slot;
  logic [XING_W-1:0] xing_upcoming;
  logic [TIMEOUT_W-1:0] timeout_limit;
  logic [NUM_SLOTS-1:0] timeout_due_q;
  logic timeout_fire;
  logic bcast_calibration;
  logic [1:0] bcast_zs_mode;
  gt_time_cfg_t bcast_time_cfg;

  logic unused_inputs;
  logic [SLOT_W-1:0] head_after_flush;
  logic [SLOT_W:0] open_after_flush;

  assign unused_inputs = ^{
    tcd_timing.xing_start,
    tcd_timing.orbit,
    tcd_timing.bc0,
    tcd_timing.l1a,
    tcd_timing.resync,
    tcd_timing.ecr,
    csr_readout_cfg.latency,
    csr_readout_cfg.force_mask,
    csr_readout_cfg.filter_enable,
    csr_readout_cfg.filter_min,
    csr_readout_cfg.filter_max,
    csr_readout_cfg.filter_pedestal,
    csr_readout_cfg.filter_thr_loss
  };

  assign release_slot = evb_l1b_release && !events_slots_flush && (open_count_q != '0);

  // allocation after a resync in the same cycle
  assign head_after_flush = events_slots_flush ? '0 : head_q;
  assign open_after_flush = events_slots_flush ? '0 : open_count_q;
  assign slots_events_free = open_after_flush < (SLOT_W + 1)'(NUM_SLOTS);
  assign slots_events_slot = head_after_flush + open_after_flush[SLOT_W-1:0];

  // broadcast in the crossing after the L1A, once the shadow copies are applied
  assign bcast_slot = head_q + bcast_count_q[SLOT_W-1:0];
  assign bcast_phase = (tcd_timing.phase >= BCAST_PHASE) || (tcd_timing.phase == '0);
  assign bcast_fire = !events_slots_flush && (bcast_count_q < open_count_q)
      && flags_ready_q[bcast_slot] && bcast_phase
      && (table_q[bcast_slot].xing != tcd_timing.xing);

  // Time-out of broadcast slots, oldest first. Each slot's elapsed time is
  // compared a cycle ahead against the crossing count of the next cycle, which
  // steps after phase 0, so only a one-bit select remains in the cycle.
  assign timeout_slot = head_q + timed_count_q[SLOT_W-1:0];
  assign xing_upcoming = tcd_timing.xing + XING_W'(tcd_timing.running && (tcd_timing.phase == '0));
  assign timeout_limit = (csr_readout_cfg.timeout < TIMEOUT_MIN) ? TIMEOUT_MIN : csr_readout_cfg.timeout;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_due_q <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        timeout_due_q[slot] <= XING_W'(xing_upcoming - table_q[slot].xing) >= XING_W'(timeout_limit);
      end
    end
  end

  assign timeout_fire = !events_slots_flush && (timed_count_q < bcast_count_q)
      && timeout_due_q[timeout_slot] && !(release_slot && (timed_count_q == '0));

  // ring pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q        <= '0;
      open_count_q  <= '0;
      bcast_count_q <= '0;
      timed_count_q <= '0;
    end else if (events_slots_flush) begin
      head_q        <= '0;
      open_count_q  <= (SLOT_W + 1)'(events_slots_alloc);
      bcast_count_q <= '0;
      timed_count_q <= '0;
    end else begin
      if (release_slot) begin
        head_q <= head_q + 1'b1;
      end
      if (release_slot || events_slots_alloc) begin
        open_count_q <= open_count_q + (SLOT_W + 1)'(events_slots_alloc)
            - (SLOT_W + 1)'(release_slot);
      end
      if (release_slot || bcast_fire) begin
        bcast_count_q <= bcast_count_q + (SLOT_W + 1)'(bcast_fire)
            - (SLOT_W + 1)'(release_slot && (bcast_count_q != '0));
      end
      if ((release_slot && (timed_count_q != '0)) || timeout_fire) begin
        timed_count_q <= timed_count_q + (SLOT_W + 1)'(timeout_fire)
            - (SLOT_W + 1)'(release_slot && (timed_count_q != '0));
      end
    end
  end

  // slot table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_ready_q <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (events_slots_alloc && (slots_events_slot == SLOT_W'(slot))) begin
          flags_ready_q[slot] <= 1'b0;
        end else if (events_slots_flags_valid && (events_slots_flags_slot == SLOT_W'(slot))) begin
          flags_ready_q[slot] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (events_slots_alloc && (slots_events_slot == SLOT_W'(slot))) begin
        table_q[slot].event_number <= events_slots_event_number;
        table_q[slot].bunch        <= tcd_timing.bunch;
        table_q[slot].xing         <= tcd_timing.xing;
        table_q[slot].calibration  <= events_slots_calibration;
      end
      if (events_slots_flags_valid && (events_slots_flags_slot == SLOT_W'(slot))) begin
        table_q[slot].flag <= events_slots_flags;
      end
    end
  end

  // calibration events take their own suppression mode and no channel timing
  assign bcast_calibration = table_q[bcast_slot].calibration;
  assign bcast_zs_mode = bcast_calibration ? csr_readout_cfg.cal_zs_mode : csr_readout_cfg.zs_mode;

  always_comb begin
    bcast_time_cfg = csr_readout_cfg.time_cfg;
    if (bcast_calibration) begin
      bcast_time_cfg.mode = TIME_OFF;
    end
  end

  // readout-input outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1b_rin_bcast_valid <= 1'b0;
      l1b_rin_timeout     <= 1'b0;
    end else begin
      l1b_rin_bcast_valid <= bcast_fire;
      l1b_rin_timeout     <= timeout_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (bcast_fire) begin
      l1b_rin_bcast.slot         <= bcast_slot;
      l1b_rin_bcast.event_number <= table_q[bcast_slot].event_number;
      l1b_rin_bcast.bunch        <= table_q[bcast_slot].bunch;
      l1b_rin_bcast.flag         <= table_q[bcast_slot].flag;
      l1b_rin_bcast.zs_mode      <= bcast_zs_mode;
      l1b_rin_bcast.zs_normal    <= csr_readout_cfg.zs_normal;
      l1b_rin_bcast.zs_minimal   <= csr_readout_cfg.zs_minimal;
      l1b_rin_bcast.time_cfg     <= bcast_time_cfg;
      l1b_rin_bcast.calibration  <= bcast_calibration;
    end
    if (timeout_fire) begin
      l1b_rin_timeout_slot <= timeout_slot;
    end
  end

  assign slots_open_count = open_count_q;

endmodule
