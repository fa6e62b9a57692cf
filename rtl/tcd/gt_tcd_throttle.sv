module gt_tcd_throttle
  import gt_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  gt_throttle_cfg_t                    csr_tcd_throttle_cfg,
    input  logic             [        SLOT_W:0] l1b_tcd_open_slots,
    input  logic             [L1A_FIFO_PTR_W:0] l1b_tcd_fifo_count,
    input  logic                                l1b_tcd_lost,
    input  logic             [   BLOCK_PTR_W:0] evb_tcd_occupancy,
    // strobe-cycle resync and out-of-sync from the timing logic
    input  logic                                timing_resync,
    input  logic                                timing_oos,
    output gt_throttle_e                        tcd_throttle
);

  logic         full_q;
  logic         oos_q;
  gt_throttle_e state_q;

  logic         full_d;
  logic         oos_d;
  logic         level_warn;
  logic         level_busy;
  gt_throttle_e state_d;

  // occupancy levels
  assign level_warn = (l1b_tcd_open_slots >= csr_tcd_throttle_cfg.warn.slots)
      || (l1b_tcd_fifo_count >= csr_tcd_throttle_cfg.warn.l1a_fifo)
      || (evb_tcd_occupancy >= csr_tcd_throttle_cfg.warn.block_beats);
  assign level_busy = (l1b_tcd_open_slots >= csr_tcd_throttle_cfg.busy.slots)
      || (l1b_tcd_fifo_count >= csr_tcd_throttle_cfg.busy.l1a_fifo)
      || (evb_tcd_occupancy >= csr_tcd_throttle_cfg.busy.block_beats);

  // sticky states, cleared by resync before the causes of the same cycle set them
  assign full_d = l1b_tcd_lost || (full_q && !timing_resync);
  assign oos_d = timing_oos || (oos_q && !timing_resync);

  // highest code that applies
  always_comb begin
    if (oos_d) begin
      state_d = THROTTLE_OUT_OF_SYNC;
    end else if (full_d) begin
      state_d = THROTTLE_FULL;
    end else if (level_busy) begin
      state_d = THROTTLE_BUSY;
    end else if (level_warn) begin
      state_d = THROTTLE_WARNING;
    end else begin
      state_d = THROTTLE_READY;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q  <= 1'b0;
      oos_q   <= 1'b0;
      state_q <= THROTTLE_READY;
    end else begin
      full_q  <= full_d;
      oos_q   <= oos_d;
      state_q <= state_d;
    end
  end

  assign tcd_throttle = state_q;

endmodule
