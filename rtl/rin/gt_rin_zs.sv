module gt_rin_zs
  import gt_pkg::*;
  import gt_rin_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             tcd_resync,
    // token stream
    input  logic                             parse_token_valid_s1,
    // verilator lint_off UNUSEDSIGNAL
    // the slot table reads the rest of the token
    input  gt_rin_token_t                    parse_token_s1,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           [LINK_WORD_W-1:0] parse_word_s1,
    // packet in progress
    input  logic                             slots_target_valid,
    input  logic           [     SLOT_W-1:0] slots_target_slot,
    input  gt_rin_zs_cfg_t                   slots_target_cfg,
    input  logic                             slots_packet_start,
    output gt_rin_totals_t                   zs_totals,
    // derandomizer write
    output logic                             zs_write_valid,
    output gt_rin_write_t                    zs_write
);

  localparam logic [PAIR_W-1:0] LastPair = PAIR_W'(PAIRS_PER_CHANNEL - 1);

  logic                                                    data_s1;
  logic                                                    last_pair_s1;
  logic           [         SAMPLE_W-1:0]                  sample_low;
  logic           [         SAMPLE_W-1:0]                  sample_high;
  logic                                                    first_pair_s1;
  logic                                                    high_over_low;
  logic                                                    low_over_peak;
  logic                                                    high_over_peak;
  logic           [         SAMPLE_W-1:0]                  peak_next;
  logic                                                    above;
  logic           [     2**CHANNEL_W-1:0]                  force_mask;
  logic                                                    forced;
  logic                                                    keep;

  logic           [         SAMPLE_W-1:0]                  peak_q;
  logic           [PAIRS_PER_CHANNEL-1:0][LINK_WORD_W-1:0] pair_word_q;

  logic                                                    keep_s2;
  logic                                                    forced_s2;
  logic           [        CHANNEL_W-1:0]                  channel_s2;
  logic                                                    write;

  gt_rin_totals_t                                          totals_q;
  logic           [        CHANNEL_W-1:0]                  count_q;

  assign data_s1 = parse_token_valid_s1 && parse_token_s1.kind == TOKEN_DATA;
  assign last_pair_s1 = parse_token_s1.pair == LastPair;

  // running peak of the channel
  assign sample_low = parse_word_s1[SAMPLE_W-1:0];
  assign sample_high = parse_word_s1[LINK_WORD_W-1:SAMPLE_W];
  assign first_pair_s1 = parse_token_s1.pair == '0;

  // The three compares run side by side, and the first pair of a channel
  // ignores the peak left from the channel before.
  assign high_over_low = sample_high > sample_low;
  assign low_over_peak = first_pair_s1 || sample_low > peak_q;
  assign high_over_peak = first_pair_s1 || sample_high > peak_q;

  always_comb begin
    if (high_over_low && high_over_peak) begin
      peak_next = sample_high;
    end else if (low_over_peak) begin
      peak_next = sample_low;
    end else begin
      peak_next = peak_q;
    end
  end

  // The peak exceeds the threshold when any of its parts does, which keeps
  // the running maximum off the threshold compare.
  assign above = peak_q > slots_target_cfg.threshold ||
      sample_low > slots_target_cfg.threshold || sample_high > slots_target_cfg.threshold;
  assign force_mask = (2 ** CHANNEL_W)'(slots_target_cfg.force_mask);
  assign forced = force_mask[parse_token_s1.channel];
  assign keep = slots_target_cfg.keep_all || forced || above;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_q <= '0;
    end else if (data_s1) begin
      peak_q <= peak_next;
    end
  end

  always_ff @(posedge clk) begin
    if (data_s1) begin
      pair_word_q[parse_token_s1.pair] <= parse_word_s1;
    end
  end

  // keep decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_s2    <= 1'b0;
      forced_s2  <= 1'b0;
      channel_s2 <= '0;
    end else begin
      keep_s2 <= data_s1 && last_pair_s1 && keep && !tcd_resync;
      if (data_s1 && last_pair_s1) begin
        forced_s2  <= forced;
        channel_s2 <= parse_token_s1.channel;
      end
    end
  end

  // The write is decided from flops only, so the read grant that it blocks
  // stays off the threshold compare.
  assign write = keep_s2 && slots_target_valid;

  // kept channels of the packet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      totals_q <= '0;
      count_q  <= '0;
    end else if (slots_packet_start) begin
      totals_q <= '0;
      count_q  <= '0;
    end else if (write) begin
      totals_q.kept_mask[channel_s2] <= 1'b1;
      totals_q.kept_sum <= totals_q.kept_sum + KEPT_SUM_W'(peak_q);
      if (forced_s2) begin
        totals_q.forced_count <= totals_q.forced_count + 1'b1;
      end else begin
        totals_q.other_count <= totals_q.other_count + 1'b1;
      end
      count_q <= count_q + 1'b1;
    end
  end

  assign zs_totals = totals_q;

  // entry of the kept channel, samples in order
  assign zs_write_valid = write;
  assign zs_write.addr = {slots_target_slot, count_q};
  assign zs_write.entry.samples = pair_word_q;
  assign zs_write.entry.forced = forced_s2;
  assign zs_write.entry.spare = '0;
  assign zs_write.entry.channel = channel_s2;

endmodule
