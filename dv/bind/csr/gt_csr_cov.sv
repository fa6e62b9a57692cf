module gt_csr_cov
  import gt_regs_pkg::*;
  import gt_csr_pkg::*;
// verilator lint_off UNUSEDSIGNAL
// a cover module reads only the fields that its points watch
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                tcd_shadow_apply,
    input logic [SHADOW_WORDS-1:0][DATA_W-1:0] staging_q,
    input logic [SHADOW_WORDS-1:0][DATA_W-1:0] applied_q,
    input logic                                scrub_shadow_repair
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // shadow registers
  c_shadow_write_applied :
  cover property (tcd_shadow_apply && staging_q != applied_q);
  c_scrub_repair :
  cover property (scrub_shadow_repair);

endmodule

bind gt_csr_shadow gt_csr_cov u_gt_csr_cov (
    .clk                (clk),
    .rst_n              (rst_n),
    .tcd_shadow_apply   (tcd_shadow_apply),
    .staging_q          (staging_q),
    .applied_q          (applied_q),
    .scrub_shadow_repair(scrub_shadow_repair)
);
