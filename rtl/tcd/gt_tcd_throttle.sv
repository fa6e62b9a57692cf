module gt_tcd_throttle
  import gt_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  gt_throttle_cfg_t                    csr_tcd_throttle_cfg,
    input  logic             [        SLOT_W:0] l1b_tcd_open_slots,
    input  logic             [L1A_FIFO_PTR_W:0] l1b_tcd_fifo_count,
    input  logic                                l1b_tcd_lost,
    input  logic                                l1b_tcd_runs_full,
    input  logic             [   BLOCK_PTR_W:0] evb_tcd_occupancy,
    // strobe-cycle resync and out-of-sync from the timing logic
    input  logic                                timing_resync,
    input  logic                                timing_oos,
    output gt_throttle_e                        tcd_throttle,
    output gt_throttle_e                        tcd_throttle_next
);

  typedef struct packed {
    logic [SLOT_W+1:0]         slots;
    logic [L1A_FIFO_PTR_W+1:0] l1a_fifo;
    logic [BLOCK_PTR_W+1:0]    block_beats;
  } margin_sum_t;

  logic         full_q;
  logic         oos_q;
  logic         resync_q;
  logic         warn_q;
  logic         busy_q;
  gt_throttle_e state_q;

  logic         full_d;
  logic         oos_d;
  logic         warn_d;
  logic         busy_d;
  margin_sum_t  with_margin;
  logic         set_warn;
  logic         set_busy;
  logic         keep_warn;
  logic         keep_busy;
  gt_throttle_e state_d;

  // occupancies raised by their margins, one bit wider so nothing wraps
  assign with_margin.slots = (SLOT_W + 2)'(l1b_tcd_open_slots)
      + (SLOT_W + 2)'(csr_tcd_throttle_cfg.hyst.slots);
  assign with_margin.l1a_fifo = (L1A_FIFO_PTR_W + 2)'(l1b_tcd_fifo_count)
      + (L1A_FIFO_PTR_W + 2)'(csr_tcd_throttle_cfg.hyst.l1a_fifo);
  assign with_margin.block_beats = (BLOCK_PTR_W + 2)'(evb_tcd_occupancy)
      + (BLOCK_PTR_W + 2)'(csr_tcd_throttle_cfg.hyst.block_beats);

  // levels set at their thresholds
  assign set_warn = (l1b_tcd_open_slots >= csr_tcd_throttle_cfg.warn.slots)
      || (l1b_tcd_fifo_count >= csr_tcd_throttle_cfg.warn.l1a_fifo)
      || (evb_tcd_occupancy >= csr_tcd_throttle_cfg.warn.block_beats);
  assign set_busy = (l1b_tcd_open_slots >= csr_tcd_throttle_cfg.busy.slots)
      || (l1b_tcd_fifo_count >= csr_tcd_throttle_cfg.busy.l1a_fifo)
      || (evb_tcd_occupancy >= csr_tcd_throttle_cfg.busy.block_beats);

  // and kept down to the threshold less the margin
  assign keep_warn = (with_margin.slots >= (SLOT_W + 2)'(csr_tcd_throttle_cfg.warn.slots))
      || (with_margin.l1a_fifo >= (L1A_FIFO_PTR_W + 2)'(csr_tcd_throttle_cfg.warn.l1a_fifo))
      || (with_margin.block_beats >= (BLOCK_PTR_W + 2)'(csr_tcd_throttle_cfg.warn.block_beats));
  assign keep_busy = (with_margin.slots >= (SLOT_W + 2)'(csr_tcd_throttle_cfg.busy.slots))
      || (with_margin.l1a_fifo >= (L1A_FIFO_PTR_W + 2)'(csr_tcd_throttle_cfg.busy.l1a_fifo))
      || (with_margin.block_beats >= (BLOCK_PTR_W + 2)'(csr_tcd_throttle_cfg.busy.block_beats));

  assign warn_d = set_warn || (warn_q && keep_warn && !timing_resync);
  assign busy_d = set_busy || (busy_q && keep_busy && !timing_resync);

  // Sticky states, cleared by resync before the causes of the same cycle set
  // them. A loss is reported two cycles after its L1A strobe, so one reported
  // in a resync cycle or the cycle after belongs to an L1A before the resync
  // and must not set FULL for the new sequence.
  assign full_d = (l1b_tcd_lost && !timing_resync && !resync_q) || (full_q && !timing_resync);
  assign oos_d = timing_oos || (oos_q && !timing_resync);

  // highest code that applies
  always_comb begin
    if (oos_d) begin
      state_d = THROTTLE_OUT_OF_SYNC;
    end else if (full_d || l1b_tcd_runs_full) begin
      state_d = THROTTLE_FULL;
    end else if (busy_d) begin
      state_d = THROTTLE_BUSY;
    end else if (warn_d) begin
      state_d = THROTTLE_WARNING;
    end else begin
      state_d = THROTTLE_READY;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q   <= 1'b0;
      oos_q    <= 1'b0;
      resync_q <= 1'b0;
      warn_q   <= 1'b0;
      busy_q   <= 1'b0;
      state_q  <= THROTTLE_READY;
    end else begin
      full_q   <= full_d;
      oos_q    <= oos_d;
      resync_q <= timing_resync;
      warn_q   <= warn_d;
      busy_q   <= busy_d;
      state_q  <= state_d;
    end
  end

  assign tcd_throttle      = state_q;
  assign tcd_throttle_next = state_d;

endmodule
