module gt_csr_cov
  import gt_pkg::*;
  import gt_regs_pkg::*;
  import gt_csr_pkg::*;
// verilator lint_off UNUSEDSIGNAL
// a cover module reads only the fields that its points watch
(
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           tcd_shadow_apply,
    input logic                                           shadow_hold,
    input logic          [  SHADOW_WORDS-1:0][DATA_W-1:0] staging_q,
    input logic          [  SHADOW_WORDS-1:0][DATA_W-1:0] applied_q,
    input logic                                           scrub_shadow_repair,
    input logic          [SHADOW_INDEX_W-1:0]             scrub_shadow_repair_index,
    input gt_csr_write_t                                  write,
    input logic                                           counter_clear,
    input logic          [    LDQ_FILL_W-1:0]             ldq_fill,
    input logic          [    LDQ_FILL_W-1:0]             ldq_fill_q,
    input logic          [    LDQ_FILL_W-1:0]             ldq_high_water,
    input logic                                           ldq_copied_q,
    input logic                                           ldq_dropped_q
);

  logic ldq_cfg_write;
  logic ldq_status_write;
  logic ldq_cfg_repair;

  assign ldq_cfg_write = write.valid && write.addr == LDQ_CFG_ADDR;
  assign ldq_status_write = write.valid && write.addr == LDQ_STATUS_ADDR;
  assign ldq_cfg_repair = scrub_shadow_repair
      && scrub_shadow_repair_index == SHADOW_INDEX_W'(LDQ_CFG_SHADOW);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // shadow registers
  c_shadow_write_applied :
  cover property (tcd_shadow_apply && staging_q != applied_q);
  c_scrub_repair :
  cover property (scrub_shadow_repair);

  // word applied at its write
  c_ldq_cfg_write :
  cover property (ldq_cfg_write && write.mask != '0);
  c_ldq_cfg_write_no_strobes :
  cover property (ldq_cfg_write && write.mask == '0);
  c_ldq_cfg_write_held :
  cover property (ldq_cfg_write && shadow_hold);
  c_ldq_cfg_write_meets_apply :
  cover property (ldq_cfg_write && tcd_shadow_apply);
  c_ldq_cfg_repair :
  cover property (ldq_cfg_repair);
  c_ldq_cfg_write_meets_repair :
  cover property (ldq_cfg_write && ldq_cfg_repair);

  // local-DAQ status and counters
  c_ldq_high_water_clear :
  cover property (ldq_status_write && ldq_high_water != '0);
  c_ldq_high_water_clear_fill_change :
  cover property (ldq_status_write && ldq_fill != ldq_fill_q);
  c_ldq_copied :
  cover property (ldq_copied_q);
  c_ldq_copied_meets_clear :
  cover property (ldq_copied_q && counter_clear);
  c_ldq_dropped :
  cover property (ldq_dropped_q);
  c_ldq_dropped_meets_clear :
  cover property (ldq_dropped_q && counter_clear);

endmodule

bind gt_csr gt_csr_cov u_gt_csr_cov (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .tcd_shadow_apply         (tcd_shadow_apply),
    .shadow_hold              (shadow_hold),
    .staging_q                (u_shadow.staging_q),
    .applied_q                (u_shadow.applied_q),
    .scrub_shadow_repair      (scrub_shadow_repair),
    .scrub_shadow_repair_index(scrub_shadow_repair_index),
    .write                    (apb_regs_write),
    .counter_clear            (ctrl_counter_clear),
    .ldq_fill                 (ldq_csr_fill),
    .ldq_fill_q               (u_ldq.fill_q),
    .ldq_high_water           (u_ldq.high_water_q),
    .ldq_copied_q             (u_ldq.copied_q),
    .ldq_dropped_q            (u_ldq.dropped_q)
);
