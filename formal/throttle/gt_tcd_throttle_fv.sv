module gt_tcd_throttle_fv
  import gt_pkg::*;
#(
    // 0 checks that FULL and OUT_OF_SYNC hold, 1 that they have a cause, 2 covers
    parameter int unsigned CHECK = 0
) (
    input logic                                clk,
    input logic             [        FC_W-1:0] fc_cmd,
    input logic                                fc_strobe,
    input gt_timing_cfg_t                      timing_cfg,
    input gt_throttle_cfg_t                    throttle_cfg,
    input logic             [        SLOT_W:0] open_slots,
    input logic             [L1A_FIFO_PTR_W:0] fifo_count,
    input logic                                lost,
    input logic                                runs_full,
    input logic             [   BLOCK_PTR_W:0] occupancy
);

  localparam bit CheckHold = CHECK == 0;
  localparam bit CheckCause = CHECK == 1;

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

  // commands of the strobe cycle
  logic resync;
  logic l1a;
  logic l1a_q;
  logic l1a_q2;
  logic l1a_resync_q;
  logic l1a_resync_q2;
  logic resync_q;

  assign resync = fc_strobe && fc_cmd[FC_RESYNC];
  assign l1a    = fc_strobe && fc_cmd[FC_L1A];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      l1a_q         <= 1'b0;
      l1a_q2        <= 1'b0;
      l1a_resync_q  <= 1'b0;
      l1a_resync_q2 <= 1'b0;
      resync_q      <= 1'b0;
    end else begin
      l1a_q         <= l1a;
      l1a_q2        <= l1a_q;
      l1a_resync_q  <= l1a && resync;
      l1a_resync_q2 <= l1a_resync_q;
      resync_q      <= resync;
    end
  end

  // The latency buffer reports a lost L1A two cycles after its strobe, and
  // never one whose strobe also carried resync, which empties the L1A FIFO.
  always @(posedge clk) begin
    if (rst_n) begin
      assume (!lost || (l1a_q2 && !l1a_resync_q2));
    end
  end

  // lost since the last resync, as of the previous cycle
  logic lost_since_resync;
  logic lost_since_resync_q;
  logic oos_since_resync;
  logic oos_since_resync_q;

  assign lost_since_resync = (lost && !resync_q && !resync) || (lost_since_resync_q && !resync);

  // an out-of-sync cause shows on its port one cycle late
  assign oos_since_resync  = (|oos_cause) || (oos_since_resync_q && !resync_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost_since_resync_q <= 1'b0;
      oos_since_resync_q  <= 1'b0;
    end else begin
      lost_since_resync_q <= lost_since_resync;
      oos_since_resync_q  <= oos_since_resync;
    end
  end

  logic sticky;
  logic sticky_q;
  assign sticky = throttle == THROTTLE_FULL || throttle == THROTTLE_OUT_OF_SYNC;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sticky_q <= 1'b0;
    end else begin
      sticky_q <= sticky;
    end
  end

  gt_throttle_e throttle_q;
  always_ff @(posedge clk) throttle_q <= throttle;

  // a run queue at its limit shows FULL in the next cycle and lets it go when it drains
  logic runs_full_q;
  logic runs_full_q2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      runs_full_q  <= 1'b0;
      runs_full_q2 <= 1'b0;
    end else begin
      runs_full_q  <= runs_full;
      runs_full_q2 <= runs_full_q;
    end
  end

  // properties, checked from the second cycle after reset
  logic checking_q = 1'b0;
  always_ff @(posedge clk) checking_q <= rst_n;

  if (CheckHold) begin : g_hold
    always @(posedge clk) begin
      if (checking_q) begin
        // FULL and OUT_OF_SYNC hold until a resync, unless a full run queue alone gave FULL
        assert (!(sticky_q && !resync_q && !runs_full_q2) || sticky);
        assert (!(throttle_q == THROTTLE_OUT_OF_SYNC && !resync_q)
                || throttle == THROTTLE_OUT_OF_SYNC);
        // never below FULL while a lost L1A is pending
        assert (!lost_since_resync_q || sticky);
        assert (!oos_since_resync || throttle == THROTTLE_OUT_OF_SYNC);
      end
    end
  end

  if (CheckCause) begin : g_cause
    always @(posedge clk) begin
      if (checking_q) begin
        // FULL only after a loss since the last resync or with the run queue at its limit
        assert (throttle != THROTTLE_FULL || lost_since_resync_q || runs_full_q);
        assert (throttle != THROTTLE_OUT_OF_SYNC || oos_since_resync);
      end
    end
  end

  if (CHECK == 2) begin : g_cover
    always @(posedge clk) begin
      if (checking_q) begin
        cover (throttle_q == THROTTLE_FULL && resync_q && throttle == THROTTLE_READY);
        cover (throttle_q == THROTTLE_OUT_OF_SYNC && resync_q && throttle == THROTTLE_BUSY);
        cover (lost_since_resync_q && throttle == THROTTLE_OUT_OF_SYNC);
        cover (throttle == THROTTLE_WARNING);
      end
    end
  end

endmodule
