module gt_cal_cov (
    input logic clk,
    input logic rst_n,
    input logic decide_next_q,
    input logic xing_start,
    input logic strobe_resync,
    input logic running_q,
    input logic decided
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // decision cycles cut short by a resync strobe in the port register
  c_cal_decision_cut :
  cover property (decide_next_q && !xing_start && strobe_resync && running_q);
  c_cal_pending_decided_in_cut :
  cover property (decided && decide_next_q && !xing_start && strobe_resync);

endmodule

bind gt_cal gt_cal_cov u_gt_cal_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .decide_next_q(decide_next_q),
    .xing_start   (tcd_timing.xing_start),
    .strobe_resync(strobe_resync),
    .running_q    (running_q),
    .decided      (decided)
);
