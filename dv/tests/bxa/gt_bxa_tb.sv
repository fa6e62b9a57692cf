module gt_bxa_tb
  import gt_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic [                             FC_W-1:0] fc_cmd,
    input  logic                                         fc_strobe,
    input  logic [                      ORBIT_LEN_W-1:0] orbit_len,
    input  logic [                          PHASE_W-1:0] capture_phase,
    input  logic [                          BUNCH_W-1:0] bx_offset,
    input  logic [                NUM_LINKS*DELAY_W-1:0] delays,
    input  logic                                         auto_align,
    input  logic [                    HIST_ORBITS_W-1:0] orbits,
    input  logic [                          BUNCH_W-1:0] window_start,
    input  logic [                                  7:0] gap_len,
    input  logic [                     HIST_COUNT_W-1:0] near_empty,
    input  logic [                          STRIP_W-1:0] occupancy_level,
    input  logic                                         mask_enable,
    input  logic [                          BUNCH_W-1:0] mask_start,
    input  logic [                          BUNCH_W-1:0] mask_length,
    input  logic                                         hist_start,
    input  logic [                        NUM_LINKS-1:0] rec_unlocked,
    input  logic [                        NUM_LINKS-1:0] rec_error,
    input  logic [                NUM_LINKS*BUNCH_W-1:0] rec_bunch,
    input  logic [NUM_LINKS*STRIPS_PER_LINK*STRIP_W-1:0] rec_strips,
    input  logic [                        NUM_LINKS-1:0] rec_valid,
    output logic                                         capture,
    output logic                                         aligned_valid,
    output logic                                         aligned_bc0_tag,
    output logic [                          BUNCH_W-1:0] aligned_bunch,
    output logic [                           XING_W-1:0] aligned_xing,
    output logic [                        NUM_LINKS-1:0] aligned_flag,
    output logic [NUM_LINKS*STRIPS_PER_LINK*STRIP_W-1:0] aligned_strips,
    output logic [                        NUM_LINKS-1:0] mismatch,
    output logic                                         hist_busy,
    output logic                                         hist_done,
    output logic                                         hist_applied,
    output logic [                        NUM_LINKS-1:0] hist_no_gap,
    output logic [                        NUM_LINKS-1:0] hist_out_of_range,
    output logic [           NUM_LINKS*HIST_INDEX_W-1:0] hist_phase,
    output logic                                         delay_write,
    output logic                                         delay_apply,
    output logic [                NUM_LINKS*DELAY_W-1:0] delay
);

  gt_timing_t                                   timing;
  gt_throttle_e                                 throttle;
  logic                                         running;
  logic                                         synced;
  gt_oos_cause_t                                oos_cause;
  gt_timing_cfg_t                               timing_cfg;
  gt_bxa_cfg_t                                  bxa_cfg;
  gt_link_rec_t    [NUM_LINKS-1:0]              records;
  gt_aligned_t                                  aligned;
  gt_hist_status_t                              hist_status;
  logic            [NUM_LINKS-1:0][DELAY_W-1:0] delay_packed;

  assign timing_cfg = '{
          orbit_len: orbit_len,
          capture_phase: capture_phase,
          bx_offset: bx_offset
      };

  always_comb begin
    bxa_cfg                      = '0;
    bxa_cfg.delay                = delays;
    bxa_cfg.hist_auto_align      = auto_align;
    bxa_cfg.hist_orbits          = orbits;
    bxa_cfg.hist_window_start    = window_start;
    bxa_cfg.hist_gap_len         = gap_len;
    bxa_cfg.hist_near_empty      = near_empty;
    bxa_cfg.hist_occupancy_level = occupancy_level;
    bxa_cfg.hist_mask_enable     = mask_enable;
    bxa_cfg.hist_mask_start      = mask_start;
    bxa_cfg.hist_mask_length     = mask_length;
    for (int link = 0; link < NUM_LINKS; link++) begin
      records[link].unlocked = rec_unlocked[link];
      records[link].error    = rec_error[link];
      records[link].bc0      = rec_bunch[link*BUNCH_W+:BUNCH_W] == '0;
      records[link].bunch    = rec_bunch[link*BUNCH_W+:BUNCH_W];
      records[link].strips   = rec_strips[link*STRIPS_PER_LINK*STRIP_W+:STRIPS_PER_LINK*STRIP_W];
    end
  end

  gt_tcd u_tcd (
      .clk                 (clk),
      .rst_n               (rst_n),
      .fc_tcd_cmd          (fc_cmd),
      .fc_tcd_strobe       (fc_strobe),
      .csr_tcd_timing_cfg  (timing_cfg),
      .csr_tcd_throttle_cfg('1),
      .l1b_tcd_open_slots  ('0),
      .l1b_tcd_fifo_count  ('0),
      .l1b_tcd_lost        (1'b0),
      .evb_tcd_occupancy   ('0),
      .tcd_timing          (timing),
      .tcd_throttle        (throttle),
      .tcd_csr_running     (running),
      .tcd_csr_synced      (synced),
      .tcd_csr_oos_cause   (oos_cause)
  );

  gt_bxa u_bxa (
      .clk                (clk),
      .rst_n              (rst_n),
      .tcd_timing         (timing),
      .fc_bxa_strobe      (fc_strobe),
      .fc_bxa_cmd         (fc_cmd),
      .csr_bxa_timing_cfg (timing_cfg),
      .csr_bxa_cfg        (bxa_cfg),
      .csr_bxa_hist_start (hist_start),
      .csr_bxa_apply      (timing.bc0),
      .lrx_bxa_rec        (records),
      .lrx_bxa_rec_valid  (rec_valid),
      .bxa_capture        (capture),
      .bxa_tpg_aligned    (aligned),
      .bxa_tpg_valid      (aligned_valid),
      .bxa_csr_mismatch   (mismatch),
      .bxa_csr_hist_status(hist_status),
      .bxa_csr_delay_write(delay_write),
      .bxa_csr_delay_apply(delay_apply),
      .bxa_csr_delay      (delay_packed)
  );

  assign aligned_bc0_tag   = aligned.bc0_tag;
  assign aligned_bunch     = aligned.bunch;
  assign aligned_xing      = aligned.xing;
  assign aligned_flag      = aligned.link_flag;
  assign aligned_strips    = aligned.strips;
  assign hist_busy         = hist_status.busy;
  assign hist_done         = hist_status.done;
  assign hist_applied      = hist_status.applied;
  assign hist_no_gap       = hist_status.no_gap;
  assign hist_out_of_range = hist_status.out_of_range;
  assign hist_phase        = hist_status.phase;
  assign delay             = delay_packed;

  logic unused_status;
  assign unused_status = ^{throttle, running, synced, oos_cause};

endmodule
