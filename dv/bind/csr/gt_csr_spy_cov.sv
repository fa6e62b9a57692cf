module gt_csr_spy_cov (
    input logic clk,
    input logic rst_n,
    input logic store,
    input logic finish,
    input logic tap_last_q
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // spy captures
  c_spy_capture :
  cover property (store && finish && tap_last_q);
  c_spy_capture_truncated :
  cover property (store && finish && !tap_last_q);

endmodule

bind gt_csr_spy gt_csr_spy_cov u_gt_csr_spy_cov (
    .clk       (clk),
    .rst_n     (rst_n),
    .store     (store),
    .finish    (finish),
    .tap_last_q(tap_last_q)
);
