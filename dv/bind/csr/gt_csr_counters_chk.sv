module gt_csr_counters_chk
  import gt_pkg::*;
  import gt_csr_pkg::*;
#(
    parameter int unsigned NUM_COUNTERS = 8,
    parameter int unsigned NUM_SUMS = 1
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          clear,
    input logic          [NUM_COUNTERS-1:0][COUNT_W-1:0] count,
    input logic          [    NUM_SUMS-1:0][COUNT_W-1:0] sum,
    input gt_rl_events_t [    NUM_SUMS-1:0]              events
);

  localparam logic [COUNT_W:0] Top = {1'b0, {COUNT_W{1'b1}}};

  // every counter only grows, saturates at its top value and clears to zero
  for (genvar index = 0; index < NUM_COUNTERS; index++) begin : g_counter
    counter_grows_a :
    assert property (@(posedge clk) disable iff (!rst_n) !clear |=> count[index] >= $past(
        count[index]
    ) && count[index] <= $past(
        count[index]
    ) + 1)
    else $error("counter %0d stepped by more than one or wrapped", index);

    counter_clears_a :
    assert property (@(posedge clk) disable iff (!rst_n) clear |=> count[index] == '0)
    else $error("counter %0d not cleared", index);
  end

  // late-channel sums add the registered count and hold at the top value
  for (genvar index = 0; index < NUM_SUMS; index++) begin : g_sum
    logic [  COUNT_W:0] expected;
    logic [COUNT_W-1:0] expected_q;
    assign expected = {1'b0, sum[index]} + (COUNT_W + 1)'(events[index].listed);

    // a register rather than $past of the sum, which Verilator samples after the edge here
    always_ff @(posedge clk) begin
      expected_q <= expected > Top ? COUNT_W'(Top) : expected[COUNT_W-1:0];
    end

    sum_adds_step_a :
    assert property (@(posedge clk) disable iff (!rst_n) !clear |=> sum[index] == expected_q)
    else $error("sum %0d did not add its step", index);

    sum_clears_a :
    assert property (@(posedge clk) disable iff (!rst_n) clear |=> sum[index] == '0)
    else $error("sum %0d not cleared", index);
  end

endmodule

bind gt_csr_counters gt_csr_counters_chk #(
    .NUM_COUNTERS(3 * NUM_LINKS + 8 * NUM_LINKS + NUM_HALO_PORTS + 7 + CAL_COUNTERS),
    .NUM_SUMS(NUM_LINKS)
) u_gt_csr_counters_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(ctrl_counter_clear),
    .count({
      bad_frames_q,
      lock_losses_q,
      mismatches_q,
      rl_count_q,
      halo_count_q,
      single_count_q,
      cal_count_q
    }),
    .sum(listed_count_q),
    .events(rl_events_q)
);
