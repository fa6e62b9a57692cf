module gt_l1b_cov
  import gt_pkg::*;
  import gt_l1b_pkg::*;
// verilator lint_off UNUSEDSIGNAL
// a cover module reads only the fields that its points watch
(
    input logic           clk,
    input logic           rst_n,
    input gt_l1b_lookup_t lbuf_events_lookup,
    input logic           lbuf_events_lookup_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  gt_l1b_part_status_t prim;
  gt_l1b_part_status_t flag;
  gt_l1b_part_status_t cand;

  assign prim = lbuf_events_lookup.prim_status;
  assign flag = lbuf_events_lookup.flag_status;
  assign cand = lbuf_events_lookup.cand_status;

  // latency-buffer reads
  c_lbuf_prim_single :
  cover property (lbuf_events_lookup_valid && prim.corrected_words != '0 && !prim.double_error);
  c_lbuf_prim_double :
  cover property (lbuf_events_lookup_valid && prim.double_error);
  c_lbuf_prim_stale :
  cover property (lbuf_events_lookup_valid && prim.stale);
  c_lbuf_flag_single :
  cover property (lbuf_events_lookup_valid && flag.corrected_words != '0 && !flag.double_error);
  c_lbuf_flag_double :
  cover property (lbuf_events_lookup_valid && flag.double_error);
  c_lbuf_flag_stale :
  cover property (lbuf_events_lookup_valid && flag.stale);
  c_lbuf_cand_single :
  cover property (lbuf_events_lookup_valid && cand.corrected_words != '0 && !cand.double_error);
  c_lbuf_cand_double :
  cover property (lbuf_events_lookup_valid && cand.double_error);
  c_lbuf_cand_stale :
  cover property (lbuf_events_lookup_valid && cand.stale);

endmodule

bind gt_l1b_lbuf gt_l1b_cov u_gt_l1b_cov (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .lbuf_events_lookup      (lbuf_events_lookup),
    .lbuf_events_lookup_valid(lbuf_events_lookup_valid)
);
