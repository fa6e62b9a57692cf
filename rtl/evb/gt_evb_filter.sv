module gt_evb_filter
  import gt_pkg::*;
  import gt_evb_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               tcd_resync,
    input  gt_readout_cfg_t                    csr_readout_cfg,
    // slot closed on every link
    input  logic                               slots_filter_valid,
    input  logic            [      SLOT_W-1:0] slots_filter_slot,
    input  gt_evb_part_t    [NUM_BUILDERS-1:0] slots_filter_part,
    input  logic                               slots_filter_incomplete,
    // channel timing of each slot, as broadcast
    input  logic            [   NUM_SLOTS-1:0] bcast_filter_timing,
    // calibration events, which are never rejected
    input  logic            [   NUM_SLOTS-1:0] bcast_filter_calibration,
    // decision back to the slot table
    output logic                               filter_slots_decide,
    output logic            [      SLOT_W-1:0] filter_slots_slot,
    output logic                               filter_slots_reject,
    // decision queue to the output handler
    output gt_decision_t                       build_out_decision,
    output logic                               build_out_decision_valid,
    output logic                               build_out_timing,
    input  logic                               out_build_decision_pop,
    output logic                               evb_csr_reject
);

  localparam int unsigned PairW = PART_SUM_W + 1;
  localparam int unsigned SliceW = 4;
  localparam int unsigned Slices = (TOTAL_COUNT_W + SliceW - 1) / SliceW;
  localparam int unsigned SliceProductW = SliceW + SAMPLE_W;
  localparam int unsigned GainW = TOTAL_SUM_W + 1;

  typedef struct packed {
    logic                    enable;
    logic [FILTER_SUM_W-1:0] minimum;
    logic [FILTER_SUM_W-1:0] maximum;
  } window_t;

  // verilator lint_off UNUSEDSIGNAL
  // the filter reads only its own settings of the readout configuration
  gt_readout_cfg_t                                        cfg;
  // verilator lint_on UNUSEDSIGNAL

  // stage 2, pair sums and settings
  logic                                                   valid_s2;
  logic            [       SLOT_W-1:0]                    slot_s2;
  logic                                                   incomplete_s2;
  logic            [              1:0][        PairW-1:0] pair_s2;
  logic            [TOTAL_COUNT_W-1:0]                    forced_s2;
  logic            [TOTAL_COUNT_W-1:0]                    other_s2;
  logic            [     SAMPLE_W-1:0]                    pedestal_s2;
  logic            [     SAMPLE_W-1:0]                    thr_loss_s2;
  window_t                                                window_s2;
  logic            [TOTAL_COUNT_W-1:0]                    forced_sum;
  logic            [TOTAL_COUNT_W-1:0]                    other_sum;

  // stage 3, kept sum and partial products
  logic                                                   valid_s3;
  logic            [       SLOT_W-1:0]                    slot_s3;
  logic                                                   incomplete_s3;
  logic            [  TOTAL_SUM_W-1:0]                    kept_s3;
  logic            [TOTAL_COUNT_W-1:0]                    forced_s3;
  logic            [TOTAL_COUNT_W-1:0]                    other_s3;
  logic            [       Slices-1:0][SliceProductW-1:0] pedestal_part_s3;
  logic            [       Slices-1:0][SliceProductW-1:0] thr_loss_part_s3;
  logic            [Slices*SliceW-1:0]                    forced_slices;
  logic            [Slices*SliceW-1:0]                    other_slices;
  logic            [    PRODUCT_W-1:0]                    pedestal_sum;
  logic            [    PRODUCT_W-1:0]                    thr_loss_sum;
  window_t                                                window_s3;

  // stage 4, corrections
  logic                                                   valid_s4;
  logic            [       SLOT_W-1:0]                    slot_s4;
  logic                                                   incomplete_s4;
  logic            [  TOTAL_SUM_W-1:0]                    kept_s4;
  logic            [TOTAL_COUNT_W-1:0]                    forced_s4;
  logic            [TOTAL_COUNT_W-1:0]                    other_s4;
  logic            [    PRODUCT_W-1:0]                    pedestal_s4;
  logic            [    PRODUCT_W-1:0]                    thr_loss_s4;
  window_t                                                window_s4;

  // stage 5, gain and loss apart
  logic                                                   valid_s5;
  logic            [       SLOT_W-1:0]                    slot_s5;
  logic                                                   incomplete_s5;
  logic            [TOTAL_COUNT_W-1:0]                    forced_s5;
  logic            [TOTAL_COUNT_W-1:0]                    other_s5;
  logic            [        GainW-1:0]                    gain_s5;
  logic            [    PRODUCT_W-1:0]                    pedestal_s5;
  window_t                                                window_s5;

  // stage 6, signed energy
  logic                                                   valid_s6;
  logic            [       SLOT_W-1:0]                    slot_s6;
  logic                                                   incomplete_s6;
  logic            [TOTAL_COUNT_W-1:0]                    forced_s6;
  logic            [TOTAL_COUNT_W-1:0]                    other_s6;
  logic signed     [ ENERGY_RAW_W-1:0]                    raw_s6;
  window_t                                                window_s6;
  logic            [ FILTER_SUM_W-1:0]                    energy;
  logic                                                   above_min;
  logic                                                   above_max;
  logic                                                   in_window;
  logic                                                   reject_s6;

  // stage 7, decision
  logic                                                   valid_s7;
  logic            [       SLOT_W-1:0]                    slot_s7;
  gt_evb_verdict_t                                        verdict_s7;
  gt_evb_verdict_t                                        head;
  logic                                                   queue_empty;
  // verilator lint_off UNUSEDSIGNAL
  // the queue holds a decision for every event of the L1A FIFO, an assertion checks it
  logic                                                   queue_full;
  // verilator lint_on UNUSEDSIGNAL

  assign cfg = csr_readout_cfg;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
      valid_s7 <= 1'b0;
    end else if (tcd_resync) begin
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
      valid_s7 <= 1'b0;
    end else begin
      valid_s2 <= slots_filter_valid;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
      valid_s6 <= valid_s5;
      valid_s7 <= valid_s6;
    end
  end

  // channel counts and pairs of partial sums, settings taken with the slot
  always_comb begin
    forced_sum = '0;
    other_sum  = '0;
    for (int builder = 0; builder < NUM_BUILDERS; builder++) begin
      forced_sum = forced_sum + TOTAL_COUNT_W'(slots_filter_part[builder].forced_count);
      other_sum  = other_sum + TOTAL_COUNT_W'(slots_filter_part[builder].other_count);
    end
  end

  always_ff @(posedge clk) begin
    if (slots_filter_valid) begin
      slot_s2 <= slots_filter_slot;
      incomplete_s2 <= slots_filter_incomplete;
      pair_s2[0] <= PairW'(slots_filter_part[0].kept_sum) + PairW'(slots_filter_part[1].kept_sum);
      pair_s2[1] <= PairW'(slots_filter_part[2].kept_sum) + PairW'(slots_filter_part[3].kept_sum);
      forced_s2 <= forced_sum;
      other_s2 <= other_sum;
      pedestal_s2 <= cfg.filter_pedestal;
      thr_loss_s2 <= cfg.filter_thr_loss;
      window_s2.enable <= cfg.filter_enable;
      window_s2.minimum <= cfg.filter_min;
      window_s2.maximum <= cfg.filter_max;
    end
  end

  // products in slices of the channel count, added up in the next stage
  assign forced_slices = (Slices * SliceW)'(forced_s2);
  assign other_slices  = (Slices * SliceW)'(other_s2);

  always_comb begin
    pedestal_sum = '0;
    thr_loss_sum = '0;
    for (int slice = 0; slice < Slices; slice++) begin
      pedestal_sum = pedestal_sum + (PRODUCT_W'(pedestal_part_s3[slice]) << (slice * SliceW));
      thr_loss_sum = thr_loss_sum + (PRODUCT_W'(thr_loss_part_s3[slice]) << (slice * SliceW));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      slot_s3 <= slot_s2;
      incomplete_s3 <= incomplete_s2;
      kept_s3 <= TOTAL_SUM_W'(pair_s2[0]) + TOTAL_SUM_W'(pair_s2[1]);
      forced_s3 <= forced_s2;
      other_s3 <= other_s2;
      for (int slice = 0; slice < Slices; slice++) begin
        pedestal_part_s3[slice] <= SliceProductW'(forced_slices[slice*SliceW+:SliceW]) *
            SliceProductW'(pedestal_s2);
        thr_loss_part_s3[slice] <= SliceProductW'(other_slices[slice*SliceW+:SliceW]) *
            SliceProductW'(thr_loss_s2);
      end
      window_s3 <= window_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      slot_s4       <= slot_s3;
      incomplete_s4 <= incomplete_s3;
      kept_s4       <= kept_s3;
      forced_s4     <= forced_s3;
      other_s4      <= other_s3;
      pedestal_s4   <= pedestal_sum;
      thr_loss_s4   <= thr_loss_sum;
      window_s4     <= window_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      slot_s5       <= slot_s4;
      incomplete_s5 <= incomplete_s4;
      forced_s5     <= forced_s4;
      other_s5      <= other_s4;
      gain_s5       <= GainW'(kept_s4) + GainW'(thr_loss_s4);
      pedestal_s5   <= pedestal_s4;
      window_s5     <= window_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      slot_s6       <= slot_s5;
      incomplete_s6 <= incomplete_s5;
      forced_s6     <= forced_s5;
      other_s6      <= other_s5;
      raw_s6        <= $signed(ENERGY_RAW_W'(gain_s5)) - $signed(ENERGY_RAW_W'(pedestal_s5));
      window_s6     <= window_s5;
    end
  end

  // The raw sum is below 2**28 by its widths, so only the low clamp acts.
  assign energy = raw_s6[ENERGY_RAW_W-1] ? '0 : raw_s6[FILTER_SUM_W-1:0];
  assign above_min = energy > window_s6.minimum;
  assign above_max = energy > window_s6.maximum;
  assign in_window = above_min && !above_max;

  // a calibration event is never rejected
  assign reject_s6 = window_s6.enable && !incomplete_s6 && !in_window
      && !bcast_filter_calibration[slot_s6];

  always_ff @(posedge clk) begin
    if (valid_s6) begin
      slot_s7                  <= slot_s6;
      verdict_s7.timing        <= bcast_filter_timing[slot_s6];
      verdict_s7.reject        <= reject_s6;
      verdict_s7.incomplete    <= incomplete_s6;
      verdict_s7.filter_enable <= window_s6.enable;
      verdict_s7.above_min     <= above_min;
      verdict_s7.above_max     <= above_max;
      verdict_s7.in_window     <= in_window;
      verdict_s7.energy        <= energy;
      verdict_s7.forced_count  <= forced_s6;
      verdict_s7.other_count   <= other_s6;
    end
  end

  assign filter_slots_decide = valid_s7;
  assign filter_slots_slot = slot_s7;
  assign filter_slots_reject = verdict_s7.reject;
  assign evb_csr_reject = valid_s7 && verdict_s7.reject;

  // decisions in slot order
  gt_evb_queue #(
      .WIDTH($bits(gt_evb_verdict_t)),
      .DEPTH(DECISION_QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (tcd_resync),
      .push     (valid_s7),
      .push_data(verdict_s7),
      .pop      (out_build_decision_pop),
      .pop_data (head),
      .empty    (queue_empty),
      .full     (queue_full)
  );

  assign build_out_decision_valid = !queue_empty;
  assign build_out_timing = head.timing;
  assign build_out_decision.reject = head.reject;
  assign build_out_decision.incomplete = head.incomplete;
  assign build_out_decision.filter_enable = head.filter_enable;
  assign build_out_decision.above_min = head.above_min;
  assign build_out_decision.above_max = head.above_max;
  assign build_out_decision.in_window = head.in_window;
  assign build_out_decision.energy = head.energy;
  assign build_out_decision.forced_count = 16'(head.forced_count);
  assign build_out_decision.other_count = 16'(head.other_count);

endmodule
