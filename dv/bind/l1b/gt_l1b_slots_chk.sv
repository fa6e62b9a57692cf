module gt_l1b_slots_chk
  import gt_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          flush,
    input logic                          alloc,
    input logic            [ SLOT_W-1:0] alloc_slot,
    input logic            [EVENT_W-1:0] alloc_event,
    input logic                          alloc_calibration,
    input logic                          free,
    input logic                          release_request,
    input logic            [ SLOT_W-1:0] head,
    input logic            [   SLOT_W:0] open_count,
    input logic                          bcast,
    input logic            [ SLOT_W-1:0] bcast_slot,
    input logic                          timeout,
    input logic            [ SLOT_W-1:0] timeout_slot,
    input logic                          bcast_out_valid,
    input logic            [ SLOT_W-1:0] bcast_out_slot,
    input logic            [EVENT_W-1:0] bcast_out_event,
    // verilator lint_off UNUSEDSIGNAL
    // only the settings of the broadcast are checked against the configuration
    input gt_slot_bcast_t                bcast_out,
    input gt_readout_cfg_t               readout_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic                          flags_valid,
    input logic            [ SLOT_W-1:0] flags_slot,
    input logic                          bcast_waiting,
    input logic                          bcast_phase,
    input logic                          bcast_later_crossing
);

  // the first edge can come at time zero, before the inputs are driven
  bit started_q;
  always_ff @(posedge clk) started_q <= 1'b1;

  logic [NUM_SLOTS-1:0] allocated_q;
  logic [NUM_SLOTS-1:0] broadcast_q;
  logic [NUM_SLOTS-1:0] timed_out_q;
  logic release_slot;

  assign release_slot = release_request && !flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q <= '0;
      broadcast_q <= '0;
      timed_out_q <= '0;
    end else begin
      if (flush) begin
        allocated_q <= '0;
        broadcast_q <= '0;
        timed_out_q <= '0;
      end else begin
        if (release_slot) begin
          allocated_q[head] <= 1'b0;
          broadcast_q[head] <= 1'b0;
          timed_out_q[head] <= 1'b0;
        end
        if (bcast) begin
          broadcast_q[bcast_slot] <= 1'b1;
        end
        if (timeout) begin
          timed_out_q[timeout_slot] <= 1'b1;
        end
      end
      if (alloc) begin
        allocated_q[alloc_slot] <= 1'b1;
      end
    end
  end

  alloc_free_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n) alloc && !flush |-> !allocated_q[alloc_slot])
  else $error("slot %0d allocated twice", alloc_slot);

  alloc_after_flush_a :
  assert property (@(posedge clk) disable iff (!rst_n) alloc && flush |-> alloc_slot == '0)
  else $error("first slot after resync is not slot 0");

  release_allocated_a :
  assert property (@(posedge clk) disable iff (!rst_n) release_slot |-> allocated_q[head])
  else $error("release of slot %0d, which is not allocated", head);

  release_after_bcast_a :
  assert property (@(posedge clk) disable iff (!rst_n) release_slot |-> broadcast_q[head])
  else $error("release of slot %0d before its broadcast", head);

  open_count_matches_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> open_count == $countones(
      allocated_q
  ))
  else $error("open slot count disagrees with the allocated slots");

  bcast_allocated_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      bcast && !flush |-> allocated_q[bcast_slot] && !broadcast_q[bcast_slot])
  else $error("broadcast of slot %0d, free or already broadcast", bcast_slot);

  timeout_broadcast_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      timeout && !flush |-> broadcast_q[timeout_slot] && !timed_out_q[timeout_slot])
  else $error("time-out of slot %0d, not open or already timed out", timeout_slot);

  // Ring order as seen at the ports. Slots are taken after the newest held
  // one and broadcast in the same order, each with the event that took it.
  logic [SLOT_W-1:0] ring_head_q;
  logic [SLOT_W:0] ring_count_q;
  logic [SLOT_W:0] ring_sent_q;
  logic [NUM_SLOTS-1:0][EVENT_W-1:0] ring_event_q;
  logic [NUM_SLOTS-1:0] ring_calibration_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_head_q  <= '0;
      ring_count_q <= '0;
      ring_sent_q  <= '0;
    end else if (flush) begin
      ring_head_q  <= '0;
      ring_count_q <= (SLOT_W + 1)'(alloc);
      ring_sent_q  <= '0;
    end else begin
      ring_head_q  <= ring_head_q + SLOT_W'(release_slot);
      ring_count_q <= ring_count_q + (SLOT_W + 1)'(alloc) - (SLOT_W + 1)'(release_slot);
      ring_sent_q  <= ring_sent_q + (SLOT_W + 1)'(bcast_out_valid) - (SLOT_W + 1)'(release_slot);
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      ring_event_q[alloc_slot] <= alloc_event;
      ring_calibration_q[alloc_slot] <= alloc_calibration;
    end
  end

  free_slots_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q |-> free == (flush || ring_count_q < (SLOT_W + 1)'(NUM_SLOTS)))
  else $error("free slot report disagrees with the ring");

  alloc_ring_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc |-> alloc_slot == (flush ? '0 : ring_head_q + SLOT_W'(ring_count_q)))
  else $error("slot %0d taken out of ring order", alloc_slot);

  bcast_ring_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      bcast_out_valid && !flush |-> bcast_out_slot == ring_head_q + SLOT_W'(ring_sent_q))
  else $error("slot %0d broadcast out of ring order", bcast_out_slot);

  bcast_event_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      bcast_out_valid && !flush |-> bcast_out_event == ring_event_q[bcast_out_slot])
  else $error("slot %0d broadcast with another event", bcast_out_slot);

  // Settings of the cycle that fired the broadcast. A calibration slot takes
  // the calibration suppression mode and has channel timing off.
  gt_time_cfg_t cal_time_cfg;

  always_comb begin
    cal_time_cfg = readout_cfg.time_cfg;
    cal_time_cfg.mode = TIME_OFF;
  end

  bcast_settings_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && bcast_out_valid && !bcast_out.calibration |-> bcast_out.zs_mode == $past(
      readout_cfg.zs_mode
  ) && bcast_out.zs_normal == $past(
      readout_cfg.zs_normal
  ) && bcast_out.zs_minimal == $past(
      readout_cfg.zs_minimal
  ) && bcast_out.time_cfg == $past(
      readout_cfg.time_cfg
  ))
  else $error("slot %0d broadcast with settings other than the active ones", bcast_out_slot);

  bcast_cal_settings_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && bcast_out_valid && bcast_out.calibration |-> bcast_out.zs_mode == $past(
      readout_cfg.cal_zs_mode
  ) && bcast_out.zs_normal == $past(
      readout_cfg.zs_normal
  ) && bcast_out.zs_minimal == $past(
      readout_cfg.zs_minimal
  ) && bcast_out.time_cfg == $past(
      cal_time_cfg
  ))
  else $error("calibration slot %0d broadcast with other settings", bcast_out_slot);

  bcast_calibration_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      bcast_out_valid && !flush |-> bcast_out.calibration == ring_calibration_q[bcast_out_slot])
  else $error("slot %0d broadcast with another calibration mark", bcast_out_slot);

  // Flags committed since each slot was taken. The flags of a normal L1A
  // come in its own crossing and its broadcast waits for a later one, so the
  // flags-ready guard of the broadcast never holds it back.
  logic [NUM_SLOTS-1:0] flagged_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flagged_q <= '0;
    end else begin
      if (flags_valid) begin
        flagged_q[flags_slot] <= 1'b1;
      end
      if (alloc) begin
        flagged_q[alloc_slot] <= 1'b0;
      end
    end
  end

  flags_before_bcast_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !flush && bcast_waiting && bcast_phase && bcast_later_crossing |-> flagged_q[bcast_slot])
  else $error("slot %0d due for broadcast before its flags", bcast_slot);

endmodule

bind gt_l1b_slots gt_l1b_slots_chk u_gt_l1b_slots_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .flush               (events_slots_flush),
    .alloc               (events_slots_alloc),
    .alloc_slot          (slots_events_slot),
    .alloc_event         (events_slots_event_number),
    .alloc_calibration   (events_slots_calibration),
    .free                (slots_events_free),
    .release_request     (evb_l1b_release),
    .head                (head_q),
    .open_count          (open_count_q),
    .bcast               (bcast_fire),
    .bcast_slot          (bcast_slot),
    .timeout             (timeout_fire),
    .timeout_slot        (timeout_slot),
    .bcast_out_valid     (l1b_rin_bcast_valid),
    .bcast_out_slot      (l1b_rin_bcast.slot),
    .bcast_out_event     (l1b_rin_bcast.event_number),
    .bcast_out           (l1b_rin_bcast),
    .readout_cfg         (csr_readout_cfg),
    .flags_valid         (events_slots_flags_valid),
    .flags_slot          (events_slots_flags_slot),
    .bcast_waiting       (bcast_count_q < open_count_q),
    .bcast_phase         (bcast_phase),
    .bcast_later_crossing(table_q[bcast_slot].xing != tcd_timing.xing)
);
