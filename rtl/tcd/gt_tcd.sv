module gt_tcd
  import gt_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    // timing receiver
    input  logic             [        FC_W-1:0] fc_tcd_cmd,
    input  logic                                fc_tcd_strobe,
    // configuration, active copies
    input  gt_timing_cfg_t                      csr_tcd_timing_cfg,
    input  gt_throttle_cfg_t                    csr_tcd_throttle_cfg,
    // occupancy for the throttle
    input  logic             [        SLOT_W:0] l1b_tcd_open_slots,
    input  logic             [L1A_FIFO_PTR_W:0] l1b_tcd_fifo_count,
    input  logic                                l1b_tcd_lost,
    input  logic                                l1b_tcd_runs_full,
    input  logic             [   BLOCK_PTR_W:0] evb_tcd_occupancy,
    // timing broadcast and throttle, with the state of the next cycle
    output gt_timing_t                          tcd_timing,
    output gt_throttle_e                        tcd_throttle,
    output gt_throttle_e                        tcd_throttle_next,
    // shadow copies applied in the strobe cycle of a BC0 in place
    output logic                                tcd_csr_apply,
    // status
    output logic                                tcd_csr_running,
    output logic                                tcd_csr_synced,
    output gt_oos_cause_t                       tcd_csr_oos_cause
);

  localparam logic [ORBIT_LEN_W-1:0] OrbitLenMin = ORBIT_LEN_W'(ORBIT_LEN_MIN);
  localparam logic [ORBIT_LEN_W-1:0] OrbitLenMax = ORBIT_LEN_W'(ORBIT_LEN_MAX);

  logic                            running_q;
  logic                            synced_q;
  logic          [    PHASE_W-1:0] phase_q;
  logic          [    BUNCH_W-1:0] bunch_q;
  logic          [    ORBIT_W-1:0] orbit_q;
  logic          [     XING_W-1:0] xing_q;
  logic                            xing_start_q;
  logic                            l1a_q;
  logic                            bc0_q;
  logic                            resync_q;
  logic                            ecr_q;
  gt_oos_cause_t                   oos_cause_q;

  logic          [    BUNCH_W-1:0] last_bunch_q;
  logic          [    ORBIT_W-1:0] orbit_plus_one_q;
  logic          [    ORBIT_W-1:0] orbit_plus_two_q;
  logic                            orbit_stepped_q;

  logic          [ORBIT_LEN_W-1:0] orbit_len;
  logic                            first_strobe;
  logic                            strobe_expected;
  logic                            strobe_resync;
  logic                            strobe_in_place;
  logic                            xing_begin;
  logic                            bc0_cmd;
  logic                            bunch_wrap;
  logic          [    BUNCH_W-1:0] bunch_next;
  logic                            orbit_step;
  logic          [    ORBIT_W-1:0] orbit_next;
  logic          [     XING_W-1:0] xing_next;
  gt_oos_cause_t                   oos_cause;

  // applied orbit length
  always_comb begin
    orbit_len = csr_tcd_timing_cfg.orbit_len;
    if (orbit_len < OrbitLenMin) begin
      orbit_len = OrbitLenMin;
    end else if (orbit_len > OrbitLenMax) begin
      orbit_len = OrbitLenMax;
    end
  end

  // The applied length is registered to keep the clamp off the strobe path.
  // It is used only at a bunch count wrap, long after a change at BC0.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_bunch_q <= BUNCH_W'(ORBIT_LEN_MAX - 1);
    end else begin
      last_bunch_q <= BUNCH_W'(orbit_len - 1'b1);
    end
  end

  // strobe classification
  assign first_strobe = fc_tcd_strobe && !running_q;
  assign strobe_expected = running_q && (phase_q == '0);
  assign strobe_resync = fc_tcd_strobe && fc_tcd_cmd[FC_RESYNC];
  assign strobe_in_place = fc_tcd_strobe && (first_strobe || strobe_expected || strobe_resync);
  assign xing_begin = first_strobe || strobe_expected || strobe_resync;
  assign bc0_cmd = strobe_in_place && fc_tcd_cmd[FC_BC0];

  // bunch count of the crossing that begins
  assign bunch_wrap = bunch_q >= last_bunch_q;

  always_comb begin
    bunch_next = bunch_q + 1'b1;
    if (first_strobe || bc0_cmd || bunch_wrap) begin
      bunch_next = '0;
    end
  end

  // out-of-sync causes
  always_comb begin
    oos_cause = '0;
    oos_cause.strobe_phase = fc_tcd_strobe && running_q && (phase_q != '0) && !strobe_resync;
    oos_cause.strobe_missing = strobe_expected && !fc_tcd_strobe;
    oos_cause.bc0_early = running_q && bc0_cmd && synced_q && (bunch_q != last_bunch_q);
    oos_cause.bc0_missing = running_q && xing_begin && !bc0_cmd && synced_q && bunch_wrap;
  end

  // The next orbit count is chosen between registered sums, so the late BC0
  // of the strobe does not ripple through an incrementer. The sums lag the
  // count by a cycle, and a step in the previous cycle picks the second one.
  assign orbit_step = xing_begin && !first_strobe && (bunch_next == '0);
  assign orbit_next = orbit_stepped_q ? orbit_plus_two_q : orbit_plus_one_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      orbit_plus_one_q <= ORBIT_W'(1);
      orbit_plus_two_q <= ORBIT_W'(2);
      orbit_stepped_q  <= 1'b0;
    end else begin
      orbit_plus_one_q <= orbit_q + ORBIT_W'(1);
      orbit_plus_two_q <= orbit_q + ORBIT_W'(2);
      orbit_stepped_q  <= orbit_step;
    end
  end

  assign xing_next = xing_q + 1'b1;

  // phase and run state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      phase_q   <= '0;
    end else begin
      if (first_strobe) begin
        running_q <= 1'b1;
      end
      if (xing_begin) begin
        phase_q <= PHASE_W'(1);
      end else if (running_q) begin
        phase_q <= phase_q + 1'b1;
      end
    end
  end

  // crossing counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bunch_q  <= '0;
      orbit_q  <= '0;
      xing_q   <= '0;
      synced_q <= 1'b0;
    end else begin
      if (xing_begin) begin
        bunch_q <= bunch_next;
      end
      if (xing_begin && !first_strobe) begin
        xing_q <= xing_next;
      end
      if (orbit_step) begin
        orbit_q <= orbit_next;
      end
      if (bc0_cmd) begin
        synced_q <= 1'b1;
      end
    end
  end

  // command pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xing_start_q <= 1'b0;
      l1a_q        <= 1'b0;
      bc0_q        <= 1'b0;
      resync_q     <= 1'b0;
      ecr_q        <= 1'b0;
      oos_cause_q  <= '0;
    end else begin
      xing_start_q <= xing_begin;
      l1a_q        <= fc_tcd_strobe && fc_tcd_cmd[FC_L1A];
      bc0_q        <= bc0_cmd;
      resync_q     <= strobe_resync;
      ecr_q        <= fc_tcd_strobe && fc_tcd_cmd[FC_ECR];
      oos_cause_q  <= oos_cause;
    end
  end

  gt_tcd_throttle u_throttle (
      .clk                 (clk),
      .rst_n               (rst_n),
      .csr_tcd_throttle_cfg(csr_tcd_throttle_cfg),
      .l1b_tcd_open_slots  (l1b_tcd_open_slots),
      .l1b_tcd_fifo_count  (l1b_tcd_fifo_count),
      .l1b_tcd_lost        (l1b_tcd_lost),
      .l1b_tcd_runs_full   (l1b_tcd_runs_full),
      .evb_tcd_occupancy   (evb_tcd_occupancy),
      .timing_resync       (strobe_resync),
      .timing_oos          (|oos_cause),
      .tcd_throttle        (tcd_throttle),
      .tcd_throttle_next   (tcd_throttle_next)
  );

  // broadcast
  always_comb begin
    tcd_timing            = '0;
    tcd_timing.running    = running_q;
    tcd_timing.xing_start = xing_start_q;
    tcd_timing.phase      = phase_q;
    tcd_timing.bunch      = bunch_q;
    tcd_timing.orbit      = orbit_q;
    tcd_timing.xing       = xing_q;
    tcd_timing.bc0        = bc0_q;
    tcd_timing.l1a        = l1a_q;
    tcd_timing.resync     = resync_q;
    tcd_timing.ecr        = ecr_q;
  end

  assign tcd_csr_apply     = bc0_cmd;
  assign tcd_csr_running   = running_q;
  assign tcd_csr_synced    = synced_q;
  assign tcd_csr_oos_cause = oos_cause_q;

  logic unused_cfg;
  assign unused_cfg = ^{csr_tcd_timing_cfg.capture_phase, csr_tcd_timing_cfg.bx_offset};

endmodule
