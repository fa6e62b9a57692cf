module gt_evb_core_chk
  import gt_pkg::*;
// verilator lint_off UNUSEDSIGNAL
// a checker reads only the fields that it checks
(
    input logic                       clk,
    input logic                       rst_n,
    input gt_timing_t                 tcd_timing,
    input logic       [NUM_LINKS-1:0] evb_rin_rd_req,
    input logic       [NUM_LINKS-1:0] rin_evb_rd_gnt,
    input logic       [NUM_LINKS-1:0] rin_evb_rd_valid,
    input logic                       build_out_decision_valid,
    input logic                       out_build_decision_pop,
    input logic                       evb_release,
    input logic                       evb_csr_reject
);
  // verilator lint_on UNUSEDSIGNAL

  // the first edge can come at time zero, before the inputs are driven
  bit started_q;
  always_ff @(posedge clk) started_q <= 1'b1;

  control_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> !$isunknown(
      {evb_rin_rd_req, build_out_decision_valid, evb_release, evb_csr_reject}
  ));

  grant_requested_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(|(rin_evb_rd_gnt & ~evb_rin_rd_req)))
  else $error("derandomizer grant without a request");

  read_data_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && $past(
      started_q, 2
  ) |-> (($past(
      evb_rin_rd_req & rin_evb_rd_gnt, 2
  ) & ~rin_evb_rd_valid) == '0))
  else $error("derandomizer data missing two cycles after a grant");

  decision_pop_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_build_decision_pop |-> build_out_decision_valid)
  else $error("decision popped from an empty queue");

endmodule

bind gt_evb_core gt_evb_core_chk u_gt_evb_core_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .tcd_timing              (tcd_timing),
    .evb_rin_rd_req          (evb_rin_rd_req),
    .rin_evb_rd_gnt          (rin_evb_rd_gnt),
    .rin_evb_rd_valid        (rin_evb_rd_valid),
    .build_out_decision_valid(build_out_decision_valid),
    .out_build_decision_pop  (out_build_decision_pop),
    .evb_release             (evb_release),
    .evb_csr_reject          (evb_csr_reject)
);
