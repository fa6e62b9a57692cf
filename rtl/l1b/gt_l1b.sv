module gt_l1b
  import gt_pkg::*;
  import gt_l1b_pkg::*;
#(
    parameter  int unsigned FIFO_DEPTH      = L1A_FIFO_DEPTH,
    parameter  int unsigned RUN_QUEUE_DEPTH = RUN_DEPTH,
    localparam int unsigned FifoEntryAddrW  = $clog2(FIFO_DEPTH)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  gt_timing_t                          tcd_timing,
    input  gt_throttle_e                        tcd_throttle,
    // calibration crossing, and the outcome of its L1A
    input  gt_cal_crossing_t                    cal_l1b_crossing,
    output gt_cal_outcome_t                     l1b_cal_outcome,
    input  gt_readout_cfg_t                     csr_readout_cfg,
    input  gt_inject_t                          csr_inject,
    output logic                                l1b_csr_inject_done,
    // trigger path results, one of each per aligned crossing
    input  gt_prim_t                            tpg_l1b_prim,
    input  logic                                tpg_l1b_valid,
    input  gt_sums_t                            tet_l1b_sums,
    input  logic                                tet_l1b_valid,
    input  gt_srflags_t                         srp_l1b_flags,
    input  logic                                srp_l1b_valid,
    input  gt_candidates_t                      clu_l1b_cand,
    input  logic                                clu_l1b_valid,
    input  gt_met_t                             met_l1b_sums,
    input  logic                                met_l1b_valid,
    // slot opened for a normal event
    output gt_slot_bcast_t                      l1b_rin_bcast,
    output logic                                l1b_rin_bcast_valid,
    // slot timed out, all links still open close it
    output logic                                l1b_rin_timeout,
    output logic             [      SLOT_W-1:0] l1b_rin_timeout_slot,
    // oldest slot released by the event builder
    input  logic                                evb_l1b_release,
    // fragment descriptors in output order
    output gt_frag_desc_t                       l1b_evb_desc,
    output logic                                l1b_evb_desc_valid,
    input  logic                                evb_l1b_desc_pop,
    // throttle inputs and status
    output logic             [        SLOT_W:0] l1b_tcd_open_slots,
    output logic             [FifoEntryAddrW:0] l1b_tcd_fifo_count,
    output logic                                l1b_tcd_lost,
    output logic                                l1b_tcd_runs_full,
    output gt_l1b_events_t                      l1b_csr_events,
    output logic             [     EVENT_W-1:0] l1b_csr_next_event
);

  gt_cal_mark_t cal_l1b_mark;

  gt_l1b_lookup_t lbuf_events_lookup;
  logic lbuf_events_lookup_valid;
  logic lbuf_events_lookup_new;

  logic events_slots_flush;
  logic events_slots_alloc;
  logic [EVENT_W-1:0] events_slots_event_number;
  logic events_slots_calibration;
  logic slots_events_free;
  logic [SLOT_W-1:0] slots_events_slot;
  logic events_slots_flags_valid;
  logic [SLOT_W-1:0] events_slots_flags_slot;
  logic [NUM_TOWERS-1:0][1:0] events_slots_flags;

  logic events_runs_flush;
  logic events_runs_close;
  logic events_runs_consume;
  logic events_runs_append;
  logic [EVENT_W-1:0] events_runs_event_number;
  logic runs_events_valid;
  logic events_runs_consume_own;
  logic [EVENT_W-1:0] events_runs_consume_number;
  logic runs_events_flushed;
  logic runs_events_renumbered;
  logic [EVENT_W-1:0] runs_events_first;
  logic runs_events_merge;
  logic runs_events_next_valid;
  logic runs_events_next_flushed;
  logic runs_events_next_merged;
  logic [EVENT_W-1:0] runs_events_next_first;

  // calibration mark of this cycle
  always_comb begin
    cal_l1b_mark.calibration = tcd_timing.xing_start ? cal_l1b_crossing.begins
        : cal_l1b_crossing.open;
    cal_l1b_mark.word = cal_l1b_crossing.word;
  end

  gt_l1b_lbuf u_lbuf (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .tcd_timing              (tcd_timing),
      .csr_lbuf_latency        (csr_readout_cfg.latency),
      .csr_inject              (csr_inject),
      .lbuf_csr_inject_done    (l1b_csr_inject_done),
      .tpg_l1b_prim            (tpg_l1b_prim),
      .tpg_l1b_valid           (tpg_l1b_valid),
      .tet_l1b_sums            (tet_l1b_sums),
      .tet_l1b_valid           (tet_l1b_valid),
      .srp_l1b_flags           (srp_l1b_flags),
      .srp_l1b_valid           (srp_l1b_valid),
      .clu_l1b_cand            (clu_l1b_cand),
      .clu_l1b_valid           (clu_l1b_valid),
      .met_l1b_sums            (met_l1b_sums),
      .met_l1b_valid           (met_l1b_valid),
      .lbuf_events_lookup      (lbuf_events_lookup),
      .lbuf_events_lookup_valid(lbuf_events_lookup_valid),
      .lbuf_events_lookup_new  (lbuf_events_lookup_new)
  );

  gt_l1b_events #(
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_events (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .tcd_timing                (tcd_timing),
      .tcd_throttle              (tcd_throttle),
      .cal_l1b_mark              (cal_l1b_mark),
      .l1b_cal_outcome           (l1b_cal_outcome),
      .lbuf_events_lookup        (lbuf_events_lookup),
      .lbuf_events_lookup_valid  (lbuf_events_lookup_valid),
      .lbuf_events_lookup_new    (lbuf_events_lookup_new),
      .events_slots_flush        (events_slots_flush),
      .events_slots_alloc        (events_slots_alloc),
      .events_slots_event_number (events_slots_event_number),
      .events_slots_calibration  (events_slots_calibration),
      .slots_events_free         (slots_events_free),
      .slots_events_slot         (slots_events_slot),
      .events_slots_flags_valid  (events_slots_flags_valid),
      .events_slots_flags_slot   (events_slots_flags_slot),
      .events_slots_flags        (events_slots_flags),
      .events_runs_flush         (events_runs_flush),
      .events_runs_close         (events_runs_close),
      .events_runs_append        (events_runs_append),
      .events_runs_event_number  (events_runs_event_number),
      .events_runs_consume       (events_runs_consume),
      .events_runs_consume_own   (events_runs_consume_own),
      .events_runs_consume_number(events_runs_consume_number),
      .runs_events_valid         (runs_events_valid),
      .runs_events_flushed       (runs_events_flushed),
      .runs_events_renumbered    (runs_events_renumbered),
      .runs_events_first         (runs_events_first),
      .runs_events_merge         (runs_events_merge),
      .runs_events_next_valid    (runs_events_next_valid),
      .runs_events_next_flushed  (runs_events_next_flushed),
      .runs_events_next_merged   (runs_events_next_merged),
      .runs_events_next_first    (runs_events_next_first),
      .l1b_evb_desc              (l1b_evb_desc),
      .l1b_evb_desc_valid        (l1b_evb_desc_valid),
      .evb_l1b_desc_pop          (evb_l1b_desc_pop),
      .l1b_tcd_fifo_count        (l1b_tcd_fifo_count),
      .l1b_tcd_lost              (l1b_tcd_lost),
      .l1b_csr_events            (l1b_csr_events),
      .l1b_csr_next_event        (l1b_csr_next_event)
  );

  gt_l1b_runs #(
      .RUN_QUEUE_DEPTH(RUN_QUEUE_DEPTH)
  ) u_runs (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .events_runs_flush         (events_runs_flush),
      .events_runs_close         (events_runs_close),
      .events_runs_consume       (events_runs_consume),
      .events_runs_consume_own   (events_runs_consume_own),
      .events_runs_consume_number(events_runs_consume_number),
      .events_runs_append        (events_runs_append),
      .events_runs_event_number  (events_runs_event_number),
      .runs_events_valid         (runs_events_valid),
      .runs_events_flushed       (runs_events_flushed),
      .runs_events_renumbered    (runs_events_renumbered),
      .runs_events_first         (runs_events_first),
      .runs_events_merge         (runs_events_merge),
      .runs_events_next_valid    (runs_events_next_valid),
      .runs_events_next_flushed  (runs_events_next_flushed),
      .runs_events_next_merged   (runs_events_next_merged),
      .runs_events_next_first    (runs_events_next_first),
      .runs_tcd_full             (l1b_tcd_runs_full)
  );

  gt_l1b_slots u_slots (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .tcd_timing               (tcd_timing),
      .csr_readout_cfg          (csr_readout_cfg),
      .events_slots_flush       (events_slots_flush),
      .events_slots_alloc       (events_slots_alloc),
      .events_slots_event_number(events_slots_event_number),
      .events_slots_calibration (events_slots_calibration),
      .slots_events_free        (slots_events_free),
      .slots_events_slot        (slots_events_slot),
      .events_slots_flags_valid (events_slots_flags_valid),
      .events_slots_flags_slot  (events_slots_flags_slot),
      .events_slots_flags       (events_slots_flags),
      .l1b_rin_bcast            (l1b_rin_bcast),
      .l1b_rin_bcast_valid      (l1b_rin_bcast_valid),
      .l1b_rin_timeout          (l1b_rin_timeout),
      .l1b_rin_timeout_slot     (l1b_rin_timeout_slot),
      .evb_l1b_release          (evb_l1b_release),
      .slots_open_count         (l1b_tcd_open_slots)
  );

endmodule
