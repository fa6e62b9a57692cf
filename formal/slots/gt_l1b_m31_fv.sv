module gt_l1b_m31_fv
  import gt_pkg::*;
  import gt_l1b_pkg::*;
(
    input logic                                clk,
    input logic             [        FC_W-1:0] fc_cmd,
    input logic                                fc_strobe,
    input gt_timing_cfg_t                      timing_cfg,
    input gt_throttle_cfg_t                    throttle_cfg,
    input gt_readout_cfg_t                     readout_cfg,
    input gt_inject_t                          inject,
    input logic             [        SLOT_W:0] open_slots,
    input logic             [L1A_FIFO_PTR_W:0] fifo_count,
    input logic                                lost,
    input logic                                runs_full,
    input logic             [   BLOCK_PTR_W:0] occupancy,
    input gt_prim_t                            prim,
    input logic                                prim_valid,
    input gt_sums_t                            sums,
    input logic                                sums_valid,
    input gt_srflags_t                         srflags,
    input logic                                srflags_valid,
    input gt_cal_crossing_t                    cal_crossing,
    input logic                                release_slot,
    input logic                                desc_pop
);

  // The product with its lemmas, which are proved here again
  gt_l1b_flags_fv #(
      .CHECK(0)
  ) u_product (
      .clk          (clk),
      .fc_cmd       (fc_cmd),
      .fc_strobe    (fc_strobe),
      .timing_cfg   (timing_cfg),
      .throttle_cfg (throttle_cfg),
      .readout_cfg  (readout_cfg),
      .inject       (inject),
      .open_slots   (open_slots),
      .fifo_count   (fifo_count),
      .lost         (lost),
      .runs_full    (runs_full),
      .occupancy    (occupancy),
      .prim         (prim),
      .prim_valid   (prim_valid),
      .sums         (sums),
      .sums_valid   (sums_valid),
      .srflags      (srflags),
      .srflags_valid(srflags_valid),
      .cal_crossing (cal_crossing),
      .release_slot (release_slot),
      .desc_pop     (desc_pop)
  );

  // The mutated slot ring beside the product's, with the same inputs. Its
  // outputs equal the product's in every cycle, so the latency buffer built
  // around it behaves as the product does.
  logic                        free;
  logic           [SLOT_W-1:0] slot;
  gt_slot_bcast_t              bcast;
  logic                        bcast_valid;
  logic                        timeout;
  logic           [SLOT_W-1:0] timeout_slot;
  logic           [  SLOT_W:0] open_count;

  gt_l1b_slots_m31 u_mutant (
      .clk                      (clk),
      .rst_n                    (u_product.rst_n),
      .tcd_timing               (u_product.timing),
      .csr_readout_cfg          (readout_cfg),
      .events_slots_flush       (u_product.u_l1b.events_slots_flush),
      .events_slots_alloc       (u_product.u_l1b.events_slots_alloc),
      .events_slots_event_number(u_product.u_l1b.events_slots_event_number),
      .events_slots_calibration (u_product.u_l1b.events_slots_calibration),
      .slots_events_free        (free),
      .slots_events_slot        (slot),
      .events_slots_flags_valid (u_product.u_l1b.events_slots_flags_valid),
      .events_slots_flags_slot  (u_product.u_l1b.events_slots_flags_slot),
      .events_slots_flags       (u_product.u_l1b.events_slots_flags),
      .l1b_rin_bcast            (bcast),
      .l1b_rin_bcast_valid      (bcast_valid),
      .l1b_rin_timeout          (timeout),
      .l1b_rin_timeout_slot     (timeout_slot),
      .evb_l1b_release          (release_slot),
      .slots_open_count         (open_count)
  );

  // both rings start from the same state where they have no reset
  always @(posedge clk) begin
    if (!u_product.rst_n) begin
      assume (u_mutant.table_q == u_product.u_l1b.u_slots.table_q);
      assume (bcast == u_product.bcast);
      assume (timeout_slot == u_product.timeout_slot);
    end
  end

  always @(posedge clk) begin
    if (u_product.rst_n) begin
      // outputs of the mutant equal the product's
      assert (free == u_product.u_l1b.slots_events_free);
      assert (slot == u_product.u_l1b.slots_events_slot);
      assert (bcast_valid == u_product.bcast_valid);
      assert (bcast == u_product.bcast);
      assert (timeout == u_product.timeout);
      assert (timeout_slot == u_product.timeout_slot);
      assert (open_count == u_product.l1b_open_slots);
      // lemmas: the same state, and the mutant's flags-ready bits cover the product's
      assert (u_mutant.head_q == u_product.u_l1b.u_slots.head_q);
      assert (u_mutant.open_count_q == u_product.u_l1b.u_slots.open_count_q);
      assert (u_mutant.bcast_count_q == u_product.u_l1b.u_slots.bcast_count_q);
      assert (u_mutant.timed_count_q == u_product.u_l1b.u_slots.timed_count_q);
      assert (u_mutant.timeout_due_q == u_product.u_l1b.u_slots.timeout_due_q);
      assert (u_mutant.table_q == u_product.u_l1b.u_slots.table_q);
      assert ((u_product.u_l1b.u_slots.flags_ready_q & ~u_mutant.flags_ready_q) == '0);
    end
  end

endmodule
