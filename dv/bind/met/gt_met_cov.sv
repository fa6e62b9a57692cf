module gt_met_cov
  import gt_pkg::*;
  import gt_met_pkg::*;
// verilator lint_off UNUSEDSIGNAL
// a cover module reads only the fields that its points watch
(
    input logic                                          clk,
    input logic                                          rst_n,
    input gt_met_cfg_t                                   csr_met_cfg,
    input logic                                          coef_load,
    input logic                                          sum_cfg_load,
    input logic        [ NUM_TOWERS-1:0][MET_COEF_W-1:0] coef_x_q,
    input logic        [ NUM_TOWERS-1:0][MET_COEF_W-1:0] coef_y_q,
    input logic                                          enable_q,
    input logic        [MET_SHIFT_W-1:0]                 shift_q,
    input logic        [  NUM_STEPS-1:0]                 step_q,
    input logic        [ MET_FULL_W-1:0]                 sum_x_q,
    input logic        [ MET_FULL_W-1:0]                 sum_y_q,
    input logic                                          clamp_x,
    input logic                                          clamp_y,
    input logic                                          saturated_x_q,
    input logic                                          saturated_y_q,
    input logic                                          error_q
);
  // verilator lint_on UNUSEDSIGNAL

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Points are taken in the step that shifts and clamps an enabled
  // crossing. The rounded sum of an exact half has its low bits at zero,
  // and it is negative, or zero for minus half a step, when the sum was.
  logic out_step;
  logic half_x;
  logic half_y;

  assign out_step = step_q[STEP_OUT-1] && enable_q;

  function automatic logic exact_half(logic [MET_FULL_W-1:0] rounded,
                                      logic [MET_SHIFT_W-1:0] shift);
    return shift != '0 && (rounded & ((MET_FULL_W'(1) << shift) - 1'b1)) == '0;
  endfunction

  function automatic logic below_zero(logic [MET_FULL_W-1:0] rounded);
    return rounded[MET_FULL_W-1] || rounded == '0;
  endfunction

  assign half_x = exact_half(sum_x_q, shift_q);
  assign half_y = exact_half(sum_y_q, shift_q);

  // directed cases
  c_clamp :
  cover property (out_step && (clamp_x || clamp_y));
  c_tower_saturated :
  cover property (out_step && ((saturated_x_q && !clamp_x) || (saturated_y_q && !clamp_y)));
  c_error :
  cover property (out_step && error_q);
  c_half_positive :
  cover property (out_step && ((half_x && !below_zero(
      sum_x_q
  )) || (half_y && !below_zero(
      sum_y_q
  ))));
  c_half_negative :
  cover property (out_step && ((half_x && below_zero(sum_x_q)) || (half_y && below_zero(sum_y_q))));
  c_enable_set :
  cover property (sum_cfg_load && csr_met_cfg.enable && !enable_q);
  c_enable_cleared :
  cover property (sum_cfg_load && !csr_met_cfg.enable && enable_q);
  c_coefficients_change_at_bc0 :
  cover property (coef_load && (csr_met_cfg.coef_x != coef_x_q || csr_met_cfg.coef_y != coef_y_q));

endmodule

bind gt_met gt_met_cov u_gt_met_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .csr_met_cfg  (csr_met_cfg),
    .coef_load    (coef_load_s0),
    .sum_cfg_load (sum_cfg_load),
    .coef_x_q     (coef_x_q),
    .coef_y_q     (coef_y_q),
    .enable_q     (enable_q),
    .shift_q      (shift_q),
    .step_q       (step_q),
    .sum_x_q      (sum_x_q),
    .sum_y_q      (sum_y_q),
    .clamp_x      (clamp_x),
    .clamp_y      (clamp_y),
    .saturated_x_q(saturated_x_q),
    .saturated_y_q(saturated_y_q),
    .error_q      (error_q)
);
