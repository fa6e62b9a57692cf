module gt_evb
  import gt_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  gt_timing_t                                         tcd_timing,
    input  gt_readout_cfg_t                                    csr_readout_cfg,
    // slot broadcast
    input  gt_slot_bcast_t                                     l1b_rin_bcast,
    input  logic                                               l1b_rin_bcast_valid,
    // readout inputs
    input  gt_close_t        [   NUM_LINKS-1:0]                rin_evb_close,
    input  logic             [   NUM_LINKS-1:0]                rin_evb_close_valid,
    output logic             [NUM_BUILDERS-1:0][   SLOT_W-1:0] evb_rin_meta_slot,
    input  gt_rin_meta_t     [   NUM_LINKS-1:0]                rin_evb_meta,
    output logic             [   NUM_LINKS-1:0]                evb_rin_rd_req,
    output logic             [   NUM_LINKS-1:0][   SLOT_W-1:0] evb_rin_rd_slot,
    output logic             [   NUM_LINKS-1:0][CHANNEL_W-1:0] evb_rin_rd_entry,
    input  logic             [   NUM_LINKS-1:0]                rin_evb_rd_gnt,
    input  logic             [   NUM_LINKS-1:0]                rin_evb_rd_valid,
    input  gt_derand_entry_t [   NUM_LINKS-1:0]                rin_evb_rd_data,
    input  logic             [   NUM_LINKS-1:0]                rin_evb_rd_double,
    // slot release, to the latency buffer and every readout input
    output logic                                               evb_release,
    // fragment descriptors
    input  gt_frag_desc_t                                      l1b_evb_desc,
    input  logic                                               l1b_evb_desc_valid,
    output logic                                               evb_l1b_desc_pop,
    // event output
    output logic             [      BEAT_W-1:0]                m_axis_tdata,
    output logic             [  BEAT_BYTES-1:0]                m_axis_tkeep,
    output logic                                               m_axis_tlast,
    output logic                                               m_axis_tvalid,
    input  logic                                               m_axis_tready,
    // status
    output logic             [   BLOCK_PTR_W:0]                evb_occupancy,
    output logic                                               evb_csr_reject
);

  gt_decision_t                                build_out_decision;
  logic                                        build_out_decision_valid;
  logic                                        build_out_timing;
  logic                                        out_build_decision_pop;
  logic         [NUM_BUILDERS-1:0]             build_out_len_valid;
  logic         [NUM_BUILDERS-1:0][       7:0] build_out_len;
  logic         [NUM_BUILDERS-1:0]             out_build_len_pop;
  logic         [NUM_BUILDERS-1:0]             build_out_beat_valid;
  logic         [NUM_BUILDERS-1:0][BEAT_W-1:0] build_out_beat;
  logic         [NUM_BUILDERS-1:0]             out_build_beat_ready;

  // builders, filter, block FIFOs and slot release
  gt_evb_core u_core (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .tcd_timing              (tcd_timing),
      .csr_readout_cfg         (csr_readout_cfg),
      .l1b_rin_bcast           (l1b_rin_bcast),
      .l1b_rin_bcast_valid     (l1b_rin_bcast_valid),
      .rin_evb_close           (rin_evb_close),
      .rin_evb_close_valid     (rin_evb_close_valid),
      .evb_rin_meta_slot       (evb_rin_meta_slot),
      .rin_evb_meta            (rin_evb_meta),
      .evb_rin_rd_req          (evb_rin_rd_req),
      .evb_rin_rd_slot         (evb_rin_rd_slot),
      .evb_rin_rd_entry        (evb_rin_rd_entry),
      .rin_evb_rd_gnt          (rin_evb_rd_gnt),
      .rin_evb_rd_valid        (rin_evb_rd_valid),
      .rin_evb_rd_data         (rin_evb_rd_data),
      .rin_evb_rd_double       (rin_evb_rd_double),
      .evb_release             (evb_release),
      .build_out_decision      (build_out_decision),
      .build_out_decision_valid(build_out_decision_valid),
      .build_out_timing        (build_out_timing),
      .out_build_decision_pop  (out_build_decision_pop),
      .build_out_len_valid     (build_out_len_valid),
      .build_out_len           (build_out_len),
      .out_build_len_pop       (out_build_len_pop),
      .build_out_beat_valid    (build_out_beat_valid),
      .build_out_beat          (build_out_beat),
      .out_build_beat_ready    (out_build_beat_ready),
      .evb_occupancy           (evb_occupancy),
      .evb_csr_reject          (evb_csr_reject)
  );

  // fragments
  gt_evb_out u_out (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .tcd_timing              (tcd_timing),
      .l1b_evb_desc            (l1b_evb_desc),
      .l1b_evb_desc_valid      (l1b_evb_desc_valid),
      .evb_l1b_desc_pop        (evb_l1b_desc_pop),
      .build_out_decision      (build_out_decision),
      .build_out_decision_valid(build_out_decision_valid),
      .build_out_timing        (build_out_timing),
      .out_build_decision_pop  (out_build_decision_pop),
      .build_out_len_valid     (build_out_len_valid),
      .build_out_len           (build_out_len),
      .out_build_len_pop       (out_build_len_pop),
      .build_out_beat_valid    (build_out_beat_valid),
      .build_out_beat          (build_out_beat),
      .out_build_beat_ready    (out_build_beat_ready),
      .m_axis_tdata            (m_axis_tdata),
      .m_axis_tkeep            (m_axis_tkeep),
      .m_axis_tlast            (m_axis_tlast),
      .m_axis_tvalid           (m_axis_tvalid),
      .m_axis_tready           (m_axis_tready)
  );

endmodule
