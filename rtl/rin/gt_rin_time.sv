module gt_rin_time
  import gt_pkg::*;
  import gt_rin_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    // token stream
    input  logic                               parse_token_valid_s1,
    // verilator lint_off UNUSEDSIGNAL
    // the slot table reads the rest of the token
    input  gt_rin_token_t                      parse_token_s1,
    // verilator lint_on UNUSEDSIGNAL
    input  logic             [LINK_WORD_W-1:0] parse_word_s1,
    // settings of the packet in progress and of the channel at the products
    input  gt_rin_time_cfg_t [  NUM_SLOTS-1:0] slots_time_cfg,
    input  logic             [     SLOT_W-1:0] slots_target_slot,
    input  logic             [     SLOT_W-1:0] zs_slot_s4,
    // timed and outside the window, for the channel at the retire stage
    output logic                               time_outside_s6
);

  localparam logic [PAIR_W-1:0] LastPair = PAIR_W'(PAIRS_PER_CHANNEL - 1);

  logic                     data_s1;

  logic                     pair_valid_s2;
  logic [       PAIR_W-1:0] pair_index_s2;
  logic [  LINK_WORD_W-1:0] pair_word_s2;
  logic [     SAMPLE_W-1:0] pedestal;
  logic [       SAMPLE_W:0] low_diff;
  logic [       SAMPLE_W:0] high_diff;
  logic [     SAMPLE_W-1:0] amp_low;
  logic [     SAMPLE_W-1:0] amp_high;

  logic                     amp_valid_s3;
  logic [       PAIR_W-1:0] amp_index_s3;
  logic [     SAMPLE_W-1:0] amp_low_s3;
  logic [     SAMPLE_W-1:0] amp_high_s3;
  logic [    AMP_SUM_W-1:0] amp_base;
  logic [ WEIGHT_SUM_W-1:0] weight_base;
  logic [ WEIGHT_SUM_W-1:0] weight_low;
  logic [ WEIGHT_SUM_W-1:0] weight_high;
  logic [    AMP_SUM_W-1:0] amp_next;
  logic [ WEIGHT_SUM_W-1:0] weight_next;

  logic                     complete_s4;
  logic [    AMP_SUM_W-1:0] amp_sum_s4;
  logic [ WEIGHT_SUM_W-1:0] weight_sum_s4;
  logic [TIME_WINDOW_W-1:0] window_low;
  logic [TIME_WINDOW_W-1:0] window_high;
  logic [   TIME_AMP_W-1:0] amp_min;

  logic                     complete_s5;
  logic [    PRODUCT_W-1:0] low_product_s5;
  logic [    PRODUCT_W-1:0] high_product_s5;
  logic [ WEIGHT_SUM_W-1:0] weight_sum_s5;
  logic                     timed_s5;
  logic [    PRODUCT_W-1:0] scaled_weight;
  logic                     in_time;

  assign data_s1 = parse_token_valid_s1 && parse_token_s1.kind == TOKEN_DATA;

  // pair register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_s2 <= 1'b0;
    end else begin
      pair_valid_s2 <= data_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (data_s1) begin
      pair_index_s2 <= parse_token_s1.pair;
      pair_word_s2  <= parse_word_s1;
    end
  end

  // subtract and clamp
  // The pedestal is taken here and not one stage earlier, because the first
  // data pair of a packet reaches s1 in the cycle that its slot is chosen.
  assign pedestal  = slots_time_cfg[slots_target_slot].pedestal;
  assign low_diff  = {1'b0, pair_word_s2[SAMPLE_W-1:0]} - {1'b0, pedestal};
  assign high_diff = {1'b0, pair_word_s2[LINK_WORD_W-1:SAMPLE_W]} - {1'b0, pedestal};
  assign amp_low   = low_diff[SAMPLE_W] ? '0 : low_diff[SAMPLE_W-1:0];
  assign amp_high  = high_diff[SAMPLE_W] ? '0 : high_diff[SAMPLE_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amp_valid_s3 <= 1'b0;
    end else begin
      amp_valid_s3 <= pair_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (pair_valid_s2) begin
      amp_index_s3 <= pair_index_s2;
      amp_low_s3   <= amp_low;
      amp_high_s3  <= amp_high;
    end
  end

  // weight and accumulate
  // Pair j holds samples 2j and 2j + 1. For j of 1 and 2 the weight 2j is a
  // shift by j, so W takes both amplitudes shifted and the high one once more.
  // The four terms of W and the three of S each end in one carry-propagate add.
  assign amp_base = amp_index_s3 == '0 ? '0 : amp_sum_s4;
  assign weight_base = amp_index_s3 == '0 ? '0 : weight_sum_s4;
  assign weight_low = amp_index_s3 == '0 ? '0 : WEIGHT_SUM_W'(amp_low_s3) << amp_index_s3;
  assign weight_high = amp_index_s3 == '0 ? '0 : WEIGHT_SUM_W'(amp_high_s3) << amp_index_s3;
  assign amp_next = amp_base + AMP_SUM_W'(amp_low_s3) + AMP_SUM_W'(amp_high_s3);
  assign weight_next = weight_base + weight_low + weight_high + WEIGHT_SUM_W'(amp_high_s3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      complete_s4 <= 1'b0;
    end else begin
      complete_s4 <= amp_valid_s3 && amp_index_s3 == LastPair;
    end
  end

  always_ff @(posedge clk) begin
    if (amp_valid_s3) begin
      amp_sum_s4    <= amp_next;
      weight_sum_s4 <= weight_next;
    end
  end

  // window products
  assign window_low = slots_time_cfg[zs_slot_s4].window_low;
  assign window_high = slots_time_cfg[zs_slot_s4].window_high;
  assign amp_min = slots_time_cfg[zs_slot_s4].amp_min;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      complete_s5 <= 1'b0;
    end else begin
      complete_s5 <= complete_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (complete_s4) begin
      low_product_s5  <= PRODUCT_W'(window_low) * PRODUCT_W'(amp_sum_s4);
      high_product_s5 <= PRODUCT_W'(window_high) * PRODUCT_W'(amp_sum_s4);
      weight_sum_s5   <= weight_sum_s4;
      timed_s5        <= amp_sum_s4 > AMP_SUM_W'(amp_min);
    end
  end

  // window compare
  assign scaled_weight = PRODUCT_W'({weight_sum_s5, TIME_FRACTION_W'(0)});
  assign in_time = low_product_s5 <= scaled_weight && scaled_weight <= high_product_s5;

  always_ff @(posedge clk) begin
    if (complete_s5) begin
      time_outside_s6 <= timed_s5 && !in_time;
    end
  end

endmodule
