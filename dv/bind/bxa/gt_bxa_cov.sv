module gt_bxa_cov (
    input logic clk,
    input logic rst_n,
    input logic active_q,
    input logic csr_bxa_hist_start,
    input logic end_s4_q,
    input logic end_s5_q,
    input logic end_s6_q,
    input logic valid_s3_q,
    input logic inside_s3_q,
    input logic before_s3_q,
    input logic masked_s3_q,
    input logic hist_gap_end
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // histogram window
  c_hist_window_before_bc0 :
  cover property (active_q && valid_s3_q && inside_s3_q && !before_s3_q);
  c_hist_window_across_bc0 :
  cover property (active_q && valid_s3_q && inside_s3_q && before_s3_q);
  c_hist_mask_inside_window :
  cover property (active_q && valid_s3_q && inside_s3_q && masked_s3_q);
  c_hist_run_end :
  cover property (hist_gap_end);

  // runs abandoned by a command
  c_hist_run_abandoned :
  cover property (active_q && csr_bxa_hist_start);
  c_hist_end_abandoned :
  cover property (csr_bxa_hist_start && (end_s4_q || end_s5_q || end_s6_q));

endmodule

bind gt_bxa_hist gt_bxa_cov u_gt_bxa_cov (
    .clk               (clk),
    .rst_n             (rst_n),
    .active_q          (active_q),
    .csr_bxa_hist_start(csr_bxa_hist_start),
    .end_s4_q          (end_s4_q),
    .end_s5_q          (end_s5_q),
    .end_s6_q          (end_s6_q),
    .valid_s3_q        (valid_s3_q),
    .inside_s3_q       (inside_s3_q),
    .before_s3_q       (before_s3_q),
    .masked_s3_q       (masked_s3_q),
    .hist_gap_end      (hist_gap_end)
);
