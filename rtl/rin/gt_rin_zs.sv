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
    input  logic           [  NUM_SLOTS-1:0] slots_kill,
    // channel timing
    input  logic                             time_outside_s6,
    output logic           [     SLOT_W-1:0] zs_slot_s4,
    // decisions
    output logic           [  NUM_SLOTS-1:0] zs_in_flight,
    output logic                             zs_retire_valid,
    output gt_rin_retire_t                   zs_retire,
    output gt_rin_totals_t                   zs_totals,
    // derandomizer write
    output logic                             zs_write_valid,
    output gt_rin_write_t                    zs_write
);

  localparam logic [PAIR_W-1:0] LastPair = PAIR_W'(PAIRS_PER_CHANNEL - 1);
  localparam logic [BUFFER_INDEX_W-1:0] LastEntry = BUFFER_INDEX_W'(BUFFER_ENTRIES - 1);

  logic data_s1;
  logic last_pair_s1;
  logic last_data_s1;
  logic [SAMPLE_W-1:0] sample_low;
  logic [SAMPLE_W-1:0] sample_high;
  logic first_pair_s1;
  logic high_over_low;
  logic low_over_peak;
  logic high_over_peak;
  logic [SAMPLE_W-1:0] peak_next;
  logic above;
  logic [2**CHANNEL_W-1:0] force_mask;
  logic forced;
  gt_rin_channel_t channel_s1;
  logic enter_s1;
  gt_rin_decision_t decision_s1;

  logic [SAMPLE_W-1:0] peak_q;
  logic [BUFFER_INDEX_W-1:0] fill_entry_q;
  logic [BUFFER_ENTRIES-1:0][PAIRS_PER_CHANNEL-1:0][LINK_WORD_W-1:0] buffer_pairs_q;
  gt_rin_channel_t [BUFFER_ENTRIES-1:0] buffer_channel_q;

  logic [DECISION_STAGES-1:0] decision_valid_q;
  gt_rin_decision_t [DECISION_STAGES-1:0] decision_q;

  logic retire_valid;
  gt_rin_decision_t retire_decision;
  gt_rin_channel_t retire_channel;
  logic [PAIRS_PER_CHANNEL-1:0][LINK_WORD_W-1:0] retire_pairs;
  logic late;
  logic drop;
  logic write;

  gt_rin_totals_t totals_q;
  gt_rin_totals_t totals_next;
  logic [CHANNEL_W-1:0] count_q;
  logic [CHANNEL_W-1:0] count_base;

  assign data_s1 = parse_token_valid_s1 && parse_token_s1.kind == TOKEN_DATA;
  assign last_pair_s1 = parse_token_s1.pair == LastPair;
  assign last_data_s1 = data_s1 && last_pair_s1;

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_q <= '0;
    end else if (data_s1) begin
      peak_q <= peak_next;
    end
  end

  // threshold rule and timing eligibility of a complete channel
  assign channel_s1.peak = peak_next;
  assign channel_s1.channel = parse_token_s1.channel;
  assign channel_s1.keep = slots_target_cfg.keep_all || forced || above;
  assign channel_s1.forced = forced;
  assign channel_s1.judged = slots_target_cfg.judge && above;
  assign channel_s1.droppable = slots_target_cfg.drop && !forced;

  // channel buffer
  // Entries are taken in turn across packets, so the next packet never
  // reuses the entry of a channel still waiting for its decision.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_entry_q <= '0;
    end else if (last_data_s1) begin
      fill_entry_q <= fill_entry_q == LastEntry ? '0 : fill_entry_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (data_s1) begin
      buffer_pairs_q[fill_entry_q][parse_token_s1.pair] <= parse_word_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (last_data_s1) begin
      buffer_channel_q[fill_entry_q] <= channel_s1;
    end
  end

  // decision pipeline
  assign enter_s1 = last_data_s1 && slots_target_valid && !slots_kill[slots_target_slot] &&
      !tcd_resync;
  assign decision_s1.first = parse_token_s1.channel == '0;
  assign decision_s1.slot = slots_target_slot;
  assign decision_s1.entry = fill_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_valid_q <= '0;
    end else if (tcd_resync) begin
      decision_valid_q <= '0;
    end else begin
      decision_valid_q[0] <= enter_s1;
      for (int unsigned stage = 1; stage < DECISION_STAGES; stage++) begin
        decision_valid_q[stage] <= decision_valid_q[stage-1] &&
            !slots_kill[decision_q[stage-1].slot];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enter_s1) begin
      decision_q[0] <= decision_s1;
    end
    for (int unsigned stage = 1; stage < DECISION_STAGES; stage++) begin
      if (decision_valid_q[stage-1]) begin
        decision_q[stage] <= decision_q[stage-1];
      end
    end
  end

  always_comb begin
    zs_in_flight = '0;
    for (int unsigned stage = 0; stage < RETIRE_STAGE; stage++) begin
      if (decision_valid_q[stage]) begin
        zs_in_flight[decision_q[stage].slot] = 1'b1;
      end
    end
  end

  assign zs_slot_s4 = decision_q[SETTINGS_STAGE].slot;

  // retire
  // The write is decided from flops only, so the read grant that it blocks
  // stays off the window compare. A decision of a slot closed in this cycle
  // still retires, and the slot table ignores it.
  assign retire_valid = decision_valid_q[RETIRE_STAGE];
  assign retire_decision = decision_q[RETIRE_STAGE];
  always_comb begin
    retire_channel = buffer_channel_q[0];
    retire_pairs   = buffer_pairs_q[0];
    for (int unsigned entry = 1; entry < BUFFER_ENTRIES; entry++) begin
      if (retire_decision.entry == BUFFER_INDEX_W'(entry)) begin
        retire_channel = buffer_channel_q[entry];
        retire_pairs   = buffer_pairs_q[entry];
      end
    end
  end

  assign late  = retire_channel.judged && time_outside_s6;
  assign drop  = late && retire_channel.droppable;
  assign write = retire_valid && retire_channel.keep && !drop;

  // sums of the packet, restarted by its first channel
  always_comb begin
    totals_next = totals_q;
    count_base  = count_q;
    if (retire_valid && retire_decision.first) begin
      totals_next = '0;
      count_base  = '0;
    end
    if (write) begin
      totals_next.kept_sum = totals_next.kept_sum + KEPT_SUM_W'(retire_channel.peak);
      if (retire_channel.forced) begin
        totals_next.forced_count = totals_next.forced_count + 1'b1;
      end else begin
        totals_next.other_count = totals_next.other_count + 1'b1;
      end
    end
    if (retire_valid && late) begin
      totals_next.late_count = totals_next.late_count + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      totals_q <= '0;
      count_q  <= '0;
    end else if (retire_valid) begin
      totals_q <= totals_next;
      count_q  <= count_base + CHANNEL_W'(write);
    end
  end

  assign zs_totals = totals_next;
  assign zs_retire_valid = retire_valid;
  assign zs_retire.slot = retire_decision.slot;
  assign zs_retire.channel = retire_channel.channel;
  assign zs_retire.kept = write;
  assign zs_retire.late = late;

  // entry of the kept channel, samples in order
  assign zs_write_valid = write;
  assign zs_write.addr = {retire_decision.slot, count_base};
  assign zs_write.entry.samples = retire_pairs;
  assign zs_write.entry.forced = retire_channel.forced;
  assign zs_write.entry.spare = '0;
  assign zs_write.entry.channel = retire_channel.channel;

endmodule
