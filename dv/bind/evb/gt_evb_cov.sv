module gt_evb_cov
  import gt_evb_pkg::*;
// verilator lint_off UNUSEDSIGNAL
// a cover module reads only the fields that its points watch
(
    input logic            clk,
    input logic            rst_n,
    input logic            valid_s7,
    input gt_evb_verdict_t verdict_s7
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic decided;

  assign decided = valid_s7 && verdict_s7.filter_enable;

  // readout energy filter decisions
  c_filter_below_min :
  cover property (decided && !verdict_s7.incomplete && !verdict_s7.above_min);
  c_filter_in_window :
  cover property (decided && !verdict_s7.incomplete && verdict_s7.in_window);
  c_filter_above_max :
  cover property (decided && !verdict_s7.incomplete && verdict_s7.above_max);
  c_filter_incomplete :
  cover property (decided && verdict_s7.incomplete);
  c_filter_incomplete_out_of_window :
  cover property (decided && verdict_s7.incomplete && !verdict_s7.in_window);

endmodule

bind gt_evb_filter gt_evb_cov u_gt_evb_cov (
    .clk       (clk),
    .rst_n     (rst_n),
    .valid_s7  (valid_s7),
    .verdict_s7(verdict_s7)
);
