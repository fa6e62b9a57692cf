module gt_top
  import gt_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    // trigger links
    input  logic [   NUM_LINKS*LINK_WORD_W-1:0] tl_data_i,
    input  logic [               NUM_LINKS-1:0] tl_valid_i,
    // readout links
    input  logic [   NUM_LINKS*LINK_WORD_W-1:0] rl_data_i,
    input  logic [               NUM_LINKS-1:0] rl_valid_i,
    // timing
    input  logic [                    FC_W-1:0] fc_cmd_i,
    input  logic                                fc_strobe_i,
    // halo in
    input  logic                                halo_n_in_valid_i,
    input  logic [                 BUNCH_W-1:0] halo_n_in_stamp_i,
    input  logic [            HALO_EDGE_NS-1:0] halo_n_in_edge_i,
    input  logic                                halo_ne_in_valid_i,
    input  logic [                 BUNCH_W-1:0] halo_ne_in_stamp_i,
    input  logic                                halo_ne_in_edge_i,
    input  logic                                halo_e_in_valid_i,
    input  logic [                 BUNCH_W-1:0] halo_e_in_stamp_i,
    input  logic [            HALO_EDGE_EW-1:0] halo_e_in_edge_i,
    input  logic                                halo_se_in_valid_i,
    input  logic [                 BUNCH_W-1:0] halo_se_in_stamp_i,
    input  logic                                halo_se_in_edge_i,
    input  logic                                halo_s_in_valid_i,
    input  logic [                 BUNCH_W-1:0] halo_s_in_stamp_i,
    input  logic [            HALO_EDGE_NS-1:0] halo_s_in_edge_i,
    input  logic                                halo_sw_in_valid_i,
    input  logic [                 BUNCH_W-1:0] halo_sw_in_stamp_i,
    input  logic                                halo_sw_in_edge_i,
    input  logic                                halo_w_in_valid_i,
    input  logic [                 BUNCH_W-1:0] halo_w_in_stamp_i,
    input  logic [            HALO_EDGE_EW-1:0] halo_w_in_edge_i,
    input  logic                                halo_nw_in_valid_i,
    input  logic [                 BUNCH_W-1:0] halo_nw_in_stamp_i,
    input  logic                                halo_nw_in_edge_i,
    // halo out
    output logic                                halo_n_out_valid_o,
    output logic [                 BUNCH_W-1:0] halo_n_out_stamp_o,
    output logic [            HALO_EDGE_NS-1:0] halo_n_out_edge_o,
    output logic                                halo_ne_out_valid_o,
    output logic [                 BUNCH_W-1:0] halo_ne_out_stamp_o,
    output logic                                halo_ne_out_edge_o,
    output logic                                halo_e_out_valid_o,
    output logic [                 BUNCH_W-1:0] halo_e_out_stamp_o,
    output logic [            HALO_EDGE_EW-1:0] halo_e_out_edge_o,
    output logic                                halo_se_out_valid_o,
    output logic [                 BUNCH_W-1:0] halo_se_out_stamp_o,
    output logic                                halo_se_out_edge_o,
    output logic                                halo_s_out_valid_o,
    output logic [                 BUNCH_W-1:0] halo_s_out_stamp_o,
    output logic [            HALO_EDGE_NS-1:0] halo_s_out_edge_o,
    output logic                                halo_sw_out_valid_o,
    output logic [                 BUNCH_W-1:0] halo_sw_out_stamp_o,
    output logic                                halo_sw_out_edge_o,
    output logic                                halo_w_out_valid_o,
    output logic [                 BUNCH_W-1:0] halo_w_out_stamp_o,
    output logic [            HALO_EDGE_EW-1:0] halo_w_out_edge_o,
    output logic                                halo_nw_out_valid_o,
    output logic [                 BUNCH_W-1:0] halo_nw_out_stamp_o,
    output logic                                halo_nw_out_edge_o,
    // trigger output
    output logic [NUM_TT_LANES*LINK_WORD_W-1:0] tt_data_o,
    output logic [               NUM_LANES-1:0] tt_valid_o,
    // event output
    output logic [                  BEAT_W-1:0] m_axis_tdata,
    output logic [              BEAT_BYTES-1:0] m_axis_tkeep,
    output logic                                m_axis_tlast,
    output logic                                m_axis_tvalid,
    input  logic                                m_axis_tready,
    // local-DAQ output
    output logic [              LDQ_WORD_W-1:0] ldq_axis_tdata,
    output logic                                ldq_axis_tlast,
    output logic                                ldq_axis_tvalid,
    input  logic                                ldq_axis_tready,
    // throttle
    output logic [                         2:0] throttle_o,
    // registers
    input  logic                                psel,
    input  logic                                penable,
    input  logic                                pwrite,
    input  logic [                        15:0] paddr,
    input  logic [                        31:0] pwdata,
    input  logic [                         3:0] pstrb,
    input  logic [                         2:0] pprot,
    output logic [                        31:0] prdata,
    output logic                                pready,
    output logic                                pslverr,
    output logic                                irq_o,
    // test pulse
    output logic                                tp_valid_o,
    output logic [               CAL_AMP_W-1:0] tp_amplitude_o,
    output logic [              NUM_TOWERS-1:0] tp_tower_mask_o
);

  logic                                                          rst_sync_n;

  logic                                                          fc_strobe_q;
  logic             [          FC_W-1:0]                         fc_cmd_q;
  logic             [     NUM_LINKS-1:0][       LINK_WORD_W-1:0] tl_data_q;
  logic             [     NUM_LINKS-1:0]                         tl_valid_q;

  gt_timing_t                                                    tcd_timing;
  gt_throttle_e                                                  tcd_throttle;
  gt_throttle_e                                                  tcd_throttle_next;
  logic                                                          tcd_csr_apply;
  logic                                                          tcd_csr_running;
  logic                                                          tcd_csr_synced;
  gt_oos_cause_t                                                 tcd_csr_oos_cause;

  gt_timing_cfg_t                                                csr_timing_cfg;
  gt_timing_cfg_t                                                csr_timing_cfg_q;
  gt_throttle_cfg_t                                              csr_throttle_cfg;
  gt_lrx_cfg_t                                                   csr_lrx_cfg;
  gt_bxa_cfg_t                                                   csr_bxa_cfg;
  gt_bxa_cfg_t                                                   csr_bxa_capture_cfg;
  logic                                                          csr_hist_mask_enable_q;
  logic             [       BUNCH_W-1:0]                         csr_hist_mask_start_q;
  logic             [       BUNCH_W-1:0]                         csr_hist_mask_length_q;
  logic                                                          csr_bxa_hist_start;
  gt_tpg_cfg_t                                                   csr_tpg_cfg;
  gt_tet_cfg_t                                                   csr_tet_cfg;
  gt_clu_cfg_t                                                   csr_clu_cfg;
  gt_met_cfg_t                                                   csr_met_cfg;
  gt_srp_cfg_t                                                   csr_srp_cfg;
  gt_readout_cfg_t                                               csr_readout_cfg;
  logic             [     NUM_LINKS-1:0][CHANNELS_PER_TOWER-1:0] csr_force_mask_q;
  gt_inject_t                                                    csr_inject;
  gt_cal_cfg_t                                                   csr_cal_cfg;
  logic                                                          csr_cal_start;
  logic                                                          csr_cal_stop;
  logic                                                          inject_csr_done;

  gt_link_rec_t     [     NUM_LINKS-1:0]                         lrx_bxa_rec;
  logic             [     NUM_LINKS-1:0]                         lrx_bxa_rec_valid;
  logic             [     NUM_LINKS-1:0]                         lrx_csr_locked;
  gt_tl_events_t    [     NUM_LINKS-1:0]                         lrx_csr_events;

  logic                                                          bxa_capture;
  gt_aligned_t                                                   bxa_tpg_aligned;
  logic                                                          bxa_tpg_valid;
  logic             [     NUM_LINKS-1:0]                         bxa_csr_mismatch;
  gt_hist_status_t                                               bxa_csr_hist_status;
  logic                                                          bxa_csr_delay_write;
  logic                                                          bxa_csr_delay_apply;
  logic                                                          csr_bxa_apply;
  logic             [     NUM_LINKS-1:0][           DELAY_W-1:0] bxa_csr_delay;

  gt_tower_et_t                                                  tpg_et;
  logic                                                          tpg_et_valid;
  gt_prim_t                                                      tpg_prim;
  logic                                                          tpg_prim_valid;

  gt_sums_t                                                      tet_sums;
  logic                                                          tet_sums_valid;

  gt_halo_t         [NUM_HALO_PORTS-1:0]                         halo_srp_in;
  gt_halo_t         [NUM_HALO_PORTS-1:0]                         srp_halo_out;
  gt_srflags_t                                                   srp_l1b_flags;
  logic                                                          srp_l1b_valid;
  logic             [NUM_HALO_PORTS-1:0]                         srp_csr_halo_missing;

  gt_candidates_t                                                clu_cand;
  logic                                                          clu_cand_valid;
  gt_met_t                                                       met_sums;
  logic                                                          met_sums_valid;
  logic             [  NUM_TT_LANES-1:0][       LINK_WORD_W-1:0] ttx_lane_data;
  logic             [     NUM_LANES-1:0]                         ttx_lane_valid;

  logic                                                          l1b_csr_inject_done;
  gt_slot_bcast_t                                                l1b_rin_bcast;
  logic                                                          l1b_rin_bcast_valid;
  logic                                                          l1b_rin_timeout;
  logic             [        SLOT_W-1:0]                         l1b_rin_timeout_slot;
  gt_frag_desc_t                                                 l1b_evb_desc;
  logic                                                          l1b_evb_desc_valid;
  logic             [          SLOT_W:0]                         l1b_tcd_open_slots;
  logic             [  L1A_FIFO_PTR_W:0]                         l1b_tcd_fifo_count;
  logic                                                          l1b_tcd_lost;
  logic                                                          l1b_tcd_runs_full;
  gt_l1b_events_t                                                l1b_csr_events;
  logic             [       EVENT_W-1:0]                         l1b_csr_next_event;
  gt_cal_outcome_t                                               l1b_cal_outcome;

  gt_cal_crossing_t                                              cal_l1b_crossing;
  gt_cal_status_t                                                cal_csr_status;
  gt_cal_events_t                                                cal_csr_events;

  logic             [     NUM_LINKS-1:0]                         rin_csr_inject_done;
  gt_close_t        [     NUM_LINKS-1:0]                         rin_evb_close;
  logic             [     NUM_LINKS-1:0]                         rin_evb_close_valid;
  gt_rin_meta_t     [     NUM_LINKS-1:0]                         rin_evb_meta;
  logic             [     NUM_LINKS-1:0]                         rin_evb_rd_gnt;
  logic             [     NUM_LINKS-1:0]                         rin_evb_rd_valid;
  gt_derand_entry_t [     NUM_LINKS-1:0]                         rin_evb_rd_data;
  logic             [     NUM_LINKS-1:0]                         rin_evb_rd_double;
  gt_rl_events_t    [     NUM_LINKS-1:0]                         rin_csr_events;

  logic             [  NUM_BUILDERS-1:0][            SLOT_W-1:0] evb_rin_meta_slot;
  logic             [     NUM_LINKS-1:0]                         evb_rin_rd_req;
  logic             [     NUM_LINKS-1:0][            SLOT_W-1:0] evb_rin_rd_slot;
  logic             [     NUM_LINKS-1:0][         CHANNEL_W-1:0] evb_rin_rd_entry;
  logic                                                          evb_release;
  logic                                                          evb_l1b_desc_pop;
  logic             [     BLOCK_PTR_W:0]                         evb_occupancy;
  logic                                                          evb_csr_reject;

  logic                                                          halo_out_unused;

  gt_ldq_cfg_t                                                   csr_ldq_cfg;
  logic                                                          csr_ldq_cfg_write;
  logic             [    LDQ_FILL_W-1:0]                         ldq_csr_fill;
  logic                                                          ldq_csr_copied;
  logic                                                          ldq_csr_dropped;

  // reset synchronizer, released on the second rising edge after rst_n rises
  gt_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Fast commands and trigger links are registered together, so the capture
  // still takes the records that complete in the capture phase of the ports.
  // Halo words are placed against the tile's own out words and readout
  // packets against their slots, so those inputs are taken as they arrive.
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      fc_strobe_q <= 1'b0;
      fc_cmd_q    <= '0;
      tl_valid_q  <= '0;
    end else begin
      fc_strobe_q <= fc_strobe_i;
      fc_cmd_q    <= fc_cmd_i;
      tl_valid_q  <= tl_valid_i;
    end
  end

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_tl_port
    always_ff @(posedge clk) begin
      if (tl_valid_i[link]) begin
        tl_data_q[link] <= tl_data_i[LINK_WORD_W*link+:LINK_WORD_W];
      end
    end
  end

  // The active copies load in the strobe cycle of the timing unit, a cycle
  // ahead of its broadcast. Captures and slot broadcasts read these settings
  // directly, so they are delayed by that cycle to change where the apply at
  // the ports puts the change.
  always_ff @(posedge clk) begin
    csr_timing_cfg_q <= csr_timing_cfg;
    csr_force_mask_q <= csr_readout_cfg.force_mask;
    csr_hist_mask_enable_q <= csr_bxa_cfg.hist_mask_enable;
    csr_hist_mask_start_q <= csr_bxa_cfg.hist_mask_start;
    csr_hist_mask_length_q <= csr_bxa_cfg.hist_mask_length;
  end

  // the histogram mask is taken by the capture, so it is delayed as the timing settings are
  always_comb begin
    csr_bxa_capture_cfg = csr_bxa_cfg;
    csr_bxa_capture_cfg.hist_mask_enable = csr_hist_mask_enable_q;
    csr_bxa_capture_cfg.hist_mask_start = csr_hist_mask_start_q;
    csr_bxa_capture_cfg.hist_mask_length = csr_hist_mask_length_q;
  end

  // timing and throttle
  gt_tcd u_tcd (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .fc_tcd_cmd          (fc_cmd_q),
      .fc_tcd_strobe       (fc_strobe_q),
      .csr_tcd_timing_cfg  (csr_timing_cfg_q),
      .csr_tcd_throttle_cfg(csr_throttle_cfg),
      .l1b_tcd_open_slots  (l1b_tcd_open_slots),
      .l1b_tcd_fifo_count  (l1b_tcd_fifo_count),
      .l1b_tcd_lost        (l1b_tcd_lost),
      .l1b_tcd_runs_full   (l1b_tcd_runs_full),
      .evb_tcd_occupancy   (evb_occupancy),
      .tcd_timing          (tcd_timing),
      .tcd_throttle        (tcd_throttle),
      .tcd_throttle_next   (tcd_throttle_next),
      .tcd_csr_apply       (tcd_csr_apply),
      .tcd_csr_running     (tcd_csr_running),
      .tcd_csr_synced      (tcd_csr_synced),
      .tcd_csr_oos_cause   (tcd_csr_oos_cause)
  );

  // The timing unit sees the fast commands a cycle after the ports, so the
  // port shows the state that the unit takes at the next edge.
  assign throttle_o = tcd_throttle_next;

  // trigger link receivers
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_lrx
    gt_lrx u_lrx (
        .clk              (clk),
        .rst_n            (rst_sync_n),
        .tl_lrx_data      (tl_data_q[link]),
        .tl_lrx_valid     (tl_valid_q[link]),
        .csr_lrx_cfg      (csr_lrx_cfg),
        .lrx_bxa_rec      (lrx_bxa_rec[link]),
        .lrx_bxa_rec_valid(lrx_bxa_rec_valid[link]),
        .lrx_csr_locked   (lrx_csr_locked[link]),
        .lrx_csr_events   (lrx_csr_events[link])
    );
  end

  // alignment
  gt_bxa u_bxa (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .tcd_timing         (tcd_timing),
      .fc_bxa_strobe      (fc_strobe_q),
      .fc_bxa_cmd         (fc_cmd_q),
      .csr_bxa_timing_cfg (csr_timing_cfg_q),
      .csr_bxa_cfg        (csr_bxa_capture_cfg),
      .csr_bxa_hist_start (csr_bxa_hist_start),
      .csr_bxa_apply      (csr_bxa_apply),
      .lrx_bxa_rec        (lrx_bxa_rec),
      .lrx_bxa_rec_valid  (lrx_bxa_rec_valid),
      .bxa_capture        (bxa_capture),
      .bxa_tpg_aligned    (bxa_tpg_aligned),
      .bxa_tpg_valid      (bxa_tpg_valid),
      .bxa_csr_mismatch   (bxa_csr_mismatch),
      .bxa_csr_hist_status(bxa_csr_hist_status),
      .bxa_csr_delay_write(bxa_csr_delay_write),
      .bxa_csr_delay_apply(bxa_csr_delay_apply),
      .bxa_csr_delay      (bxa_csr_delay)
  );

  // primitive generator
  gt_tpg u_tpg (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .csr_tpg_cfg    (csr_tpg_cfg),
      .bxa_tpg_aligned(bxa_tpg_aligned),
      .bxa_tpg_valid  (bxa_tpg_valid),
      .tpg_et         (tpg_et),
      .tpg_et_valid   (tpg_et_valid),
      .tpg_prim       (tpg_prim),
      .tpg_prim_valid (tpg_prim_valid)
  );

  // total energy
  gt_tet u_tet (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .csr_tet_cfg   (csr_tet_cfg),
      .tpg_tet_et    (tpg_et),
      .tpg_tet_valid (tpg_et_valid),
      .tet_sums      (tet_sums),
      .tet_sums_valid(tet_sums_valid)
  );

  // cluster finder
  gt_clu u_clu (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .csr_clu_cfg       (csr_clu_cfg),
      .tpg_clu_et        (tpg_et),
      .tpg_clu_et_valid  (tpg_et_valid),
      .tpg_clu_prim      (tpg_prim),
      .tpg_clu_prim_valid(tpg_prim_valid),
      .clu_cand          (clu_cand),
      .clu_cand_valid    (clu_cand_valid)
  );

  // transverse-energy sums
  gt_met u_met (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .csr_met_cfg     (csr_met_cfg),
      .tpg_met_et      (tpg_et),
      .tpg_met_et_valid(tpg_et_valid),
      .met_sums        (met_sums),
      .met_sums_valid  (met_sums_valid)
  );

  // selective readout and halo ports
  always_comb begin
    halo_srp_in = '0;
    halo_srp_in[HALO_N] = '{halo_n_in_valid_i, halo_n_in_stamp_i, HALO_EDGE_MAX'(halo_n_in_edge_i)};
    halo_srp_in[HALO_NE] = '{
        halo_ne_in_valid_i,
        halo_ne_in_stamp_i,
        HALO_EDGE_MAX'(halo_ne_in_edge_i)
    };
    halo_srp_in[HALO_E] = '{halo_e_in_valid_i, halo_e_in_stamp_i, HALO_EDGE_MAX'(halo_e_in_edge_i)};
    halo_srp_in[HALO_SE] = '{
        halo_se_in_valid_i,
        halo_se_in_stamp_i,
        HALO_EDGE_MAX'(halo_se_in_edge_i)
    };
    halo_srp_in[HALO_S] = '{halo_s_in_valid_i, halo_s_in_stamp_i, HALO_EDGE_MAX'(halo_s_in_edge_i)};
    halo_srp_in[HALO_SW] = '{
        halo_sw_in_valid_i,
        halo_sw_in_stamp_i,
        HALO_EDGE_MAX'(halo_sw_in_edge_i)
    };
    halo_srp_in[HALO_W] = '{halo_w_in_valid_i, halo_w_in_stamp_i, HALO_EDGE_MAX'(halo_w_in_edge_i)};
    halo_srp_in[HALO_NW] = '{
        halo_nw_in_valid_i,
        halo_nw_in_stamp_i,
        HALO_EDGE_MAX'(halo_nw_in_edge_i)
    };
  end

  gt_srp u_srp (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .csr_srp_cfg         (csr_srp_cfg),
      .csr_srp_orbit_len   (csr_timing_cfg_q.orbit_len),
      .tpg_srp_et          (tpg_et),
      .tpg_srp_valid       (tpg_et_valid),
      .halo_srp_in         (halo_srp_in),
      .srp_halo_out        (srp_halo_out),
      .srp_l1b_flags       (srp_l1b_flags),
      .srp_l1b_valid       (srp_l1b_valid),
      .srp_csr_halo_missing(srp_csr_halo_missing)
  );

  assign halo_n_out_valid_o = srp_halo_out[HALO_N].valid;
  assign halo_n_out_stamp_o = srp_halo_out[HALO_N].stamp;
  assign halo_n_out_edge_o = srp_halo_out[HALO_N].edge_bits[HALO_EDGE_NS-1:0];
  assign halo_ne_out_valid_o = srp_halo_out[HALO_NE].valid;
  assign halo_ne_out_stamp_o = srp_halo_out[HALO_NE].stamp;
  assign halo_ne_out_edge_o = srp_halo_out[HALO_NE].edge_bits[0];
  assign halo_e_out_valid_o = srp_halo_out[HALO_E].valid;
  assign halo_e_out_stamp_o = srp_halo_out[HALO_E].stamp;
  assign halo_e_out_edge_o = srp_halo_out[HALO_E].edge_bits[HALO_EDGE_EW-1:0];
  assign halo_se_out_valid_o = srp_halo_out[HALO_SE].valid;
  assign halo_se_out_stamp_o = srp_halo_out[HALO_SE].stamp;
  assign halo_se_out_edge_o = srp_halo_out[HALO_SE].edge_bits[0];
  assign halo_s_out_valid_o = srp_halo_out[HALO_S].valid;
  assign halo_s_out_stamp_o = srp_halo_out[HALO_S].stamp;
  assign halo_s_out_edge_o = srp_halo_out[HALO_S].edge_bits[HALO_EDGE_NS-1:0];
  assign halo_sw_out_valid_o = srp_halo_out[HALO_SW].valid;
  assign halo_sw_out_stamp_o = srp_halo_out[HALO_SW].stamp;
  assign halo_sw_out_edge_o = srp_halo_out[HALO_SW].edge_bits[0];
  assign halo_w_out_valid_o = srp_halo_out[HALO_W].valid;
  assign halo_w_out_stamp_o = srp_halo_out[HALO_W].stamp;
  assign halo_w_out_edge_o = srp_halo_out[HALO_W].edge_bits[HALO_EDGE_EW-1:0];
  assign halo_nw_out_valid_o = srp_halo_out[HALO_NW].valid;
  assign halo_nw_out_stamp_o = srp_halo_out[HALO_NW].stamp;
  assign halo_nw_out_edge_o = srp_halo_out[HALO_NW].edge_bits[0];

  // The edge bits of the narrower ports are left-aligned by index, and the
  // unit drives the bits past each port's width to zero.
  assign halo_out_unused = ^{
    srp_halo_out[HALO_NE].edge_bits[HALO_EDGE_MAX-1:1],
    srp_halo_out[HALO_E].edge_bits[HALO_EDGE_MAX-1:HALO_EDGE_EW],
    srp_halo_out[HALO_SE].edge_bits[HALO_EDGE_MAX-1:1],
    srp_halo_out[HALO_SW].edge_bits[HALO_EDGE_MAX-1:1],
    srp_halo_out[HALO_W].edge_bits[HALO_EDGE_MAX-1:HALO_EDGE_EW],
    srp_halo_out[HALO_NW].edge_bits[HALO_EDGE_MAX-1:1]
  };

  // trigger output
  gt_ttx u_ttx (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .bxa_capture   (bxa_capture),
      .tpg_ttx_prim  (tpg_prim),
      .tpg_ttx_valid (tpg_prim_valid),
      .tet_ttx_sums  (tet_sums),
      .tet_ttx_valid (tet_sums_valid),
      .clu_ttx_cand  (clu_cand),
      .clu_ttx_valid (clu_cand_valid),
      .met_ttx_sums  (met_sums),
      .met_ttx_valid (met_sums_valid),
      .ttx_lane_data (ttx_lane_data),
      .ttx_lane_valid(ttx_lane_valid)
  );

  assign tt_data_o  = ttx_lane_data;
  assign tt_valid_o = ttx_lane_valid;

  // latency buffer and events
  gt_l1b u_l1b (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .tcd_timing          (tcd_timing),
      .tcd_throttle        (tcd_throttle),
      .csr_readout_cfg     (csr_readout_cfg),
      .csr_inject          (csr_inject),
      .l1b_csr_inject_done (l1b_csr_inject_done),
      .tpg_l1b_prim        (tpg_prim),
      .tpg_l1b_valid       (tpg_prim_valid),
      .tet_l1b_sums        (tet_sums),
      .tet_l1b_valid       (tet_sums_valid),
      .srp_l1b_flags       (srp_l1b_flags),
      .srp_l1b_valid       (srp_l1b_valid),
      .clu_l1b_cand        (clu_cand),
      .clu_l1b_valid       (clu_cand_valid),
      .met_l1b_sums        (met_sums),
      .met_l1b_valid       (met_sums_valid),
      .l1b_rin_bcast       (l1b_rin_bcast),
      .l1b_rin_bcast_valid (l1b_rin_bcast_valid),
      .l1b_rin_timeout     (l1b_rin_timeout),
      .l1b_rin_timeout_slot(l1b_rin_timeout_slot),
      .evb_l1b_release     (evb_release),
      .l1b_evb_desc        (l1b_evb_desc),
      .l1b_evb_desc_valid  (l1b_evb_desc_valid),
      .evb_l1b_desc_pop    (evb_l1b_desc_pop),
      .l1b_tcd_open_slots  (l1b_tcd_open_slots),
      .l1b_tcd_fifo_count  (l1b_tcd_fifo_count),
      .l1b_tcd_lost        (l1b_tcd_lost),
      .l1b_tcd_runs_full   (l1b_tcd_runs_full),
      .l1b_csr_events      (l1b_csr_events),
      .l1b_csr_next_event  (l1b_csr_next_event),
      .cal_l1b_crossing    (cal_l1b_crossing),
      .l1b_cal_outcome     (l1b_cal_outcome)
  );

  // calibration sequencer and test pulse
  gt_cal u_cal (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .tcd_timing      (tcd_timing),
      .fc_cal_strobe   (fc_strobe_q),
      .fc_cal_cmd      (fc_cmd_q),
      .csr_timing_cfg  (csr_timing_cfg),
      .csr_cal_cfg     (csr_cal_cfg),
      .csr_cal_start   (csr_cal_start),
      .csr_cal_stop    (csr_cal_stop),
      .l1b_cal_outcome (l1b_cal_outcome),
      .cal_l1b_crossing(cal_l1b_crossing),
      .cal_csr_status  (cal_csr_status),
      .cal_csr_events  (cal_csr_events),
      .tp_valid_o      (tp_valid_o),
      .tp_amplitude_o  (tp_amplitude_o),
      .tp_tower_mask_o (tp_tower_mask_o)
  );

  // readout inputs
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_rin
    localparam int unsigned Builder = link / LINKS_PER_BUILDER;

    gt_rin #(
        .LINK_INDEX(link)
    ) u_rin (
        .clk                 (clk),
        .rst_n               (rst_sync_n),
        .tcd_timing          (tcd_timing),
        .rl_rin_data         (rl_data_i[LINK_WORD_W*link+:LINK_WORD_W]),
        .rl_rin_valid        (rl_valid_i[link]),
        .csr_rin_force_mask  (csr_force_mask_q[link]),
        .csr_inject          (csr_inject),
        .rin_csr_inject_done (rin_csr_inject_done[link]),
        .l1b_rin_bcast       (l1b_rin_bcast),
        .l1b_rin_bcast_valid (l1b_rin_bcast_valid),
        .l1b_rin_timeout     (l1b_rin_timeout),
        .l1b_rin_timeout_slot(l1b_rin_timeout_slot),
        .evb_rin_release     (evb_release),
        .rin_evb_close       (rin_evb_close[link]),
        .rin_evb_close_valid (rin_evb_close_valid[link]),
        .evb_rin_meta_slot   (evb_rin_meta_slot[Builder]),
        .rin_evb_meta        (rin_evb_meta[link]),
        .evb_rin_rd_req      (evb_rin_rd_req[link]),
        .evb_rin_rd_slot     (evb_rin_rd_slot[link]),
        .evb_rin_rd_entry    (evb_rin_rd_entry[link]),
        .rin_evb_rd_gnt      (rin_evb_rd_gnt[link]),
        .rin_evb_rd_valid    (rin_evb_rd_valid[link]),
        .rin_evb_rd_data     (rin_evb_rd_data[link]),
        .rin_evb_rd_double   (rin_evb_rd_double[link]),
        .rin_csr_events      (rin_csr_events[link])
    );
  end

  // event builder and output
  gt_evb u_evb (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .tcd_timing         (tcd_timing),
      .csr_readout_cfg    (csr_readout_cfg),
      .l1b_rin_bcast      (l1b_rin_bcast),
      .l1b_rin_bcast_valid(l1b_rin_bcast_valid),
      .rin_evb_close      (rin_evb_close),
      .rin_evb_close_valid(rin_evb_close_valid),
      .evb_rin_meta_slot  (evb_rin_meta_slot),
      .rin_evb_meta       (rin_evb_meta),
      .evb_rin_rd_req     (evb_rin_rd_req),
      .evb_rin_rd_slot    (evb_rin_rd_slot),
      .evb_rin_rd_entry   (evb_rin_rd_entry),
      .rin_evb_rd_gnt     (rin_evb_rd_gnt),
      .rin_evb_rd_valid   (rin_evb_rd_valid),
      .rin_evb_rd_data    (rin_evb_rd_data),
      .rin_evb_rd_double  (rin_evb_rd_double),
      .evb_release        (evb_release),
      .l1b_evb_desc       (l1b_evb_desc),
      .l1b_evb_desc_valid (l1b_evb_desc_valid),
      .evb_l1b_desc_pop   (evb_l1b_desc_pop),
      .m_axis_tdata       (m_axis_tdata),
      .m_axis_tkeep       (m_axis_tkeep),
      .m_axis_tlast       (m_axis_tlast),
      .m_axis_tvalid      (m_axis_tvalid),
      .m_axis_tready      (m_axis_tready),
      .evb_occupancy      (evb_occupancy),
      .evb_csr_reject     (evb_csr_reject)
  );

  // registers
  assign inject_csr_done = l1b_csr_inject_done || |rin_csr_inject_done;

  gt_csr u_csr (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .paddr               (paddr),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .pprot               (pprot),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .irq_o               (irq_o),
      .tcd_timing          (tcd_timing),
      .tcd_csr_apply       (tcd_csr_apply),
      .csr_timing_cfg      (csr_timing_cfg),
      .csr_throttle_cfg    (csr_throttle_cfg),
      .csr_lrx_cfg         (csr_lrx_cfg),
      .csr_bxa_cfg         (csr_bxa_cfg),
      .csr_bxa_hist_start  (csr_bxa_hist_start),
      .csr_bxa_apply       (csr_bxa_apply),
      .csr_tpg_cfg         (csr_tpg_cfg),
      .csr_tet_cfg         (csr_tet_cfg),
      .csr_clu_cfg         (csr_clu_cfg),
      .csr_met_cfg         (csr_met_cfg),
      .csr_srp_cfg         (csr_srp_cfg),
      .csr_readout_cfg     (csr_readout_cfg),
      .csr_cal_cfg         (csr_cal_cfg),
      .csr_cal_start       (csr_cal_start),
      .csr_cal_stop        (csr_cal_stop),
      .csr_inject          (csr_inject),
      .inject_csr_done     (inject_csr_done),
      .tcd_csr_throttle    (tcd_throttle),
      .tcd_csr_running     (tcd_csr_running),
      .tcd_csr_synced      (tcd_csr_synced),
      .tcd_csr_oos_cause   (tcd_csr_oos_cause),
      .lrx_csr_locked      (lrx_csr_locked),
      .lrx_csr_events      (lrx_csr_events),
      .bxa_csr_mismatch    (bxa_csr_mismatch),
      .bxa_csr_hist_status (bxa_csr_hist_status),
      .bxa_csr_delay_write (bxa_csr_delay_write),
      .bxa_csr_delay_apply (bxa_csr_delay_apply),
      .bxa_csr_delay       (bxa_csr_delay),
      .srp_csr_halo_missing(srp_csr_halo_missing),
      .l1b_csr_events      (l1b_csr_events),
      .l1b_csr_next_event  (l1b_csr_next_event),
      .rin_csr_events      (rin_csr_events),
      .evb_csr_reject      (evb_csr_reject),
      .evb_csr_occupancy   (evb_occupancy),
      .cal_csr_status      (cal_csr_status),
      .cal_csr_events      (cal_csr_events),
      .axis_csr_tdata      (m_axis_tdata),
      .axis_csr_tlast      (m_axis_tlast),
      .axis_csr_tvalid     (m_axis_tvalid),
      .axis_csr_tready     (m_axis_tready),
      .csr_ldq_cfg         (csr_ldq_cfg),
      .csr_ldq_cfg_write   (csr_ldq_cfg_write),
      .ldq_csr_fill        (ldq_csr_fill),
      .ldq_csr_copied      (ldq_csr_copied),
      .ldq_csr_dropped     (ldq_csr_dropped)
  );

  // local-DAQ port, a copy of selected fragments from the event output
  gt_ldq u_ldq (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .axis_ldq_tdata   (m_axis_tdata),
      .axis_ldq_tlast   (m_axis_tlast),
      .axis_ldq_tvalid  (m_axis_tvalid),
      .axis_ldq_tready  (m_axis_tready),
      .csr_ldq_cfg      (csr_ldq_cfg),
      .csr_ldq_cfg_write(csr_ldq_cfg_write),
      .ldq_axis_tdata   (ldq_axis_tdata),
      .ldq_axis_tlast   (ldq_axis_tlast),
      .ldq_axis_tvalid  (ldq_axis_tvalid),
      .ldq_axis_tready  (ldq_axis_tready),
      .ldq_csr_fill     (ldq_csr_fill),
      .ldq_csr_copied   (ldq_csr_copied),
      .ldq_csr_dropped  (ldq_csr_dropped)
  );

endmodule
