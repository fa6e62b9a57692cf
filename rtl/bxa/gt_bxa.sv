module gt_bxa
  import gt_pkg::*;
  import gt_bxa_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  gt_timing_t                                   tcd_timing,
    // fast-command strobe, to place the capture in the strobe cycle
    input  logic                                         fc_bxa_strobe,
    input  logic            [     FC_W-1:0]              fc_bxa_cmd,
    input  gt_timing_cfg_t                               csr_bxa_timing_cfg,
    input  gt_bxa_cfg_t                                  csr_bxa_cfg,
    input  logic                                         csr_bxa_hist_start,
    // the cycle after an apply of the shadow copies
    input  logic                                         csr_bxa_apply,
    input  gt_link_rec_t    [NUM_LINKS-1:0]              lrx_bxa_rec,
    input  logic            [NUM_LINKS-1:0]              lrx_bxa_rec_valid,
    // one-cycle pulse in the capture cycle
    output logic                                         bxa_capture,
    // aligned crossing, valid for one cycle at a fixed offset from the capture
    output gt_aligned_t                                  bxa_tpg_aligned,
    output logic                                         bxa_tpg_valid,
    // status and counters
    output logic            [NUM_LINKS-1:0]              bxa_csr_mismatch,
    output gt_hist_status_t                              bxa_csr_hist_status,
    // auto-align result written to the staging delays, and applied with the
    // write when the apply of its BC0 has already passed
    output logic                                         bxa_csr_delay_write,
    output logic                                         bxa_csr_delay_apply,
    output logic            [NUM_LINKS-1:0][DELAY_W-1:0] bxa_csr_delay
);

  localparam int unsigned SpacingW = $clog2(CYCLES_PER_XING) + 1;
  localparam logic [SpacingW-1:0] MinSpacing = SpacingW'(CYCLES_PER_XING);

  logic         [   SpacingW-1:0] spacing_q;

  logic         [    PHASE_W-1:0] strobe_phase;
  logic                           strobe_running;
  logic                           capture;
  logic         [ORBIT_LEN_W-1:0] orbit_len;
  logic         [  NUM_LINKS-1:0] occupied;

  logic                           hist_start;
  gt_bxa_step_t                   hist_step;
  logic                           hist_step_valid;
  logic                           hist_end;
  logic                           hist_busy;

  // Phase of the port in this cycle. The broadcast is registered and shows
  // the old phase in the strobe cycle of the first strobe or of a resync, so
  // the strobe itself is looked at here.
  always_comb begin
    strobe_phase   = tcd_timing.phase;
    strobe_running = tcd_timing.running || fc_bxa_strobe;
    if (fc_bxa_strobe && (fc_bxa_cmd[FC_RESYNC] || !tcd_timing.running)) begin
      strobe_phase = '0;
    end
  end

  // capture, at least one crossing after the previous one
  assign capture = strobe_running && (strobe_phase == csr_bxa_timing_cfg.capture_phase)
      && (spacing_q >= MinSpacing);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spacing_q <= MinSpacing;
    end else if (capture) begin
      spacing_q <= SpacingW'(1);
    end else if (spacing_q < MinSpacing) begin
      spacing_q <= spacing_q + 1'b1;
    end
  end

  assign orbit_len = applied_orbit_len(csr_bxa_timing_cfg.orbit_len);

  // histogram occupancy of the records before their delay
  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      occupied[link] = 1'b0;
      for (int strip = 0; strip < STRIPS_PER_LINK; strip++) begin
        if (lrx_bxa_rec[link].strips[strip] > csr_bxa_cfg.hist_occupancy_level) begin
          occupied[link] = 1'b1;
        end
      end
      if (lrx_bxa_rec[link].error || lrx_bxa_rec[link].unlocked) begin
        occupied[link] = 1'b0;
      end
    end
  end

  gt_bxa_ring u_ring (
      .clk             (clk),
      .rst_n           (rst_n),
      .capture         (capture),
      .lrx_bxa_rec     (lrx_bxa_rec),
      .timing_bunch    (tcd_timing.bunch),
      .timing_xing     (tcd_timing.xing),
      .orbit_len       (orbit_len),
      .bx_offset       (csr_bxa_timing_cfg.bx_offset),
      .csr_delay       (csr_bxa_cfg.delay),
      .bxa_tpg_aligned (bxa_tpg_aligned),
      .bxa_tpg_valid   (bxa_tpg_valid),
      .bxa_csr_mismatch(bxa_csr_mismatch)
  );

  gt_bxa_hist u_hist (
      .clk               (clk),
      .rst_n             (rst_n),
      .capture           (capture),
      .occupied          (occupied),
      .timing_bunch      (tcd_timing.bunch),
      .timing_orbit      (tcd_timing.orbit[HistPassW-1:0]),
      .timing_bc0        (tcd_timing.bc0),
      .orbit_len         (orbit_len),
      .orbits            (csr_bxa_cfg.hist_orbits),
      .window_start      (csr_bxa_cfg.hist_window_start),
      .mask_enable       (csr_bxa_cfg.hist_mask_enable),
      .mask_start        (csr_bxa_cfg.hist_mask_start),
      .mask_length       (csr_bxa_cfg.hist_mask_length),
      .csr_bxa_hist_start(csr_bxa_hist_start),
      .hist_gap_start    (hist_start),
      .hist_gap_step     (hist_step),
      .hist_gap_valid    (hist_step_valid),
      .hist_gap_end      (hist_end),
      .hist_busy         (hist_busy)
  );

  gt_bxa_gap u_gap (
      .clk                (clk),
      .rst_n              (rst_n),
      .hist_gap_start     (hist_start),
      .hist_gap_step      (hist_step),
      .hist_gap_valid     (hist_step_valid),
      .hist_gap_end       (hist_end),
      .gap_len            (csr_bxa_cfg.hist_gap_len),
      .near_empty         (csr_bxa_cfg.hist_near_empty),
      .auto_align         (csr_bxa_cfg.hist_auto_align),
      .csr_delay          (csr_bxa_cfg.delay),
      .csr_bxa_hist_start (csr_bxa_hist_start),
      .capture            (capture),
      .csr_bxa_apply      (csr_bxa_apply),
      .bx_offset          (csr_bxa_timing_cfg.bx_offset),
      .hist_busy          (hist_busy),
      .bxa_csr_hist_status(bxa_csr_hist_status),
      .bxa_csr_delay_write(bxa_csr_delay_write),
      .bxa_csr_delay_apply(bxa_csr_delay_apply),
      .bxa_csr_delay      (bxa_csr_delay)
  );

  assign bxa_capture = capture;

  // Held records are sampled at the capture, so the completion strobe is
  // only looked at by the bound checker.
  logic unused_inputs;
  assign unused_inputs = ^{
    lrx_bxa_rec_valid,
    fc_bxa_cmd[FC_L1A],
    fc_bxa_cmd[FC_BC0],
    fc_bxa_cmd[FC_ECR],
    tcd_timing.xing_start,
    tcd_timing.orbit[ORBIT_W-1:HistPassW],
    tcd_timing.l1a,
    tcd_timing.resync,
    tcd_timing.ecr
  };

endmodule
