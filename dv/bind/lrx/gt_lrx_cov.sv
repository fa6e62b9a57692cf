module gt_lrx_cov (
    input logic clk,
    input logic rst_n,
    input logic check_valid,
    input logic acquire,
    input logic unlock,
    input logic bad_frame,
    input logic locked_q
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic was_locked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      was_locked_q <= 1'b0;
    end else if (check_valid && unlock) begin
      was_locked_q <= 1'b1;
    end
  end

  // lock changes
  c_first_lock :
  cover property (check_valid && acquire && !locked_q && !was_locked_q);
  c_word_slip :
  cover property (check_valid && acquire && locked_q);
  c_bad_frame_kept_lock :
  cover property (check_valid && bad_frame && !unlock);
  c_unlock :
  cover property (check_valid && unlock);
  c_relock :
  cover property (check_valid && acquire && !locked_q && was_locked_q);

endmodule

bind gt_lrx gt_lrx_cov u_gt_lrx_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .check_valid(check_valid),
    .acquire    (acquire),
    .unlock     (unlock),
    .bad_frame  (bad_frame),
    .locked_q   (locked_q)
);
