module gt_met_chk
  import gt_pkg::*;
// verilator lint_off UNUSEDSIGNAL
// a checker reads only the fields that it checks
(
    input logic                                           clk,
    input logic                                           rst_n,
    input gt_met_cfg_t                                    csr_met_cfg,
    input gt_tower_et_t                                   tpg_met_et,
    input logic                                           tpg_met_et_valid,
    input gt_met_t                                        met_sums,
    input logic                                           met_sums_valid,
    input logic                                           coef_load,
    input logic                                           sum_cfg_load,
    input logic         [       ET_W-1:0]                 min_et_q,
    input logic         [ NUM_TOWERS-1:0][MET_COEF_W-1:0] coef_x_q,
    input logic         [ NUM_TOWERS-1:0][MET_COEF_W-1:0] coef_y_q,
    input logic                                           enable_q,
    input logic         [MET_SHIFT_W-1:0]                 shift_q
);
  // verilator lint_on UNUSEDSIGNAL

  // Tower Et is valid at C + 16 and gt_ttx snapshots the newest sums at the
  // end of C + 26, so the sums must be valid by C + 25.
  localparam int unsigned Latency = 9;
  localparam longint SumMax = (longint'(1) << (MET_SUM_W - 1)) - 1;
  localparam longint SumMin = -(longint'(1) << (MET_SUM_W - 1));

  // the first edge can come at time zero, before the inputs are driven
  bit started_q;
  always_ff @(posedge clk) started_q <= 1'b1;

  valid_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> !$isunknown(
      {tpg_met_et_valid, met_sums_valid}
  ));

  input_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) tpg_met_et_valid |-> !$isunknown(tpg_met_et))
  else $error("energies unknown while valid");

  output_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) met_sums_valid |-> !$isunknown(met_sums))
  else $error("sums unknown while valid");

  // The multipliers are shared over the cycles of a crossing, so a second
  // crossing within eight cycles would corrupt the first.
  input_spacing_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      tpg_met_et_valid |=> !tpg_met_et_valid [* CYCLES_PER_XING - 1])
  else $error("two crossings of energies within one crossing");

  // one result per crossing at a fixed latency
  latency_a :
  assert property (@(posedge clk) disable iff (!rst_n) tpg_met_et_valid |-> ##Latency met_sums_valid)
  else $error("sums missing %0d cycles after the energies", Latency);

  no_extra_sums_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && met_sums_valid |-> $past(
      tpg_met_et_valid, Latency
  ))
  else $error("sums without energies");

  output_spacing_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      met_sums_valid |=> !met_sums_valid [* CYCLES_PER_XING - 1])
  else $error("two sums within one crossing");

  tag_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      tpg_met_et_valid |-> ##Latency met_sums.tag == $past(
      tpg_met_et.tag, Latency
  ))
  else $error("crossing tag changed in the sums unit");

  disabled_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      met_sums_valid && !met_sums.sums.enable |-> met_sums.sums == '0)
  else $error("sums or bits not zero while disabled");

  // Settings of each crossing, formed apart from the unit: the active copy
  // at a BC0-tagged crossing, and the settings of the crossing before
  // otherwise. The active copy does not change between the tagged crossing
  // and the loads of its copies, because the apply comes crossings earlier.
  gt_met_cfg_t crossing_cfg;
  gt_met_cfg_t crossing_cfg_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crossing_cfg_q.enable <= gt_regs_pkg::MET_CFG_RESET[gt_regs_pkg::MET_CFG_ENABLE_LSB];
      crossing_cfg_q.min_et <= gt_regs_pkg::MET_CFG_RESET[gt_regs_pkg::MET_CFG_MIN_LSB+:ET_W];
      crossing_cfg_q.shift <=
          gt_regs_pkg::MET_CFG_RESET[gt_regs_pkg::MET_CFG_SHIFT_LSB+:MET_SHIFT_W];
      crossing_cfg_q.coef_x <= {NUM_TOWERS{
          gt_regs_pkg::MET_COEF_RESET[gt_regs_pkg::MET_COEF_CX_LSB+:MET_COEF_W]}};
      crossing_cfg_q.coef_y <= {NUM_TOWERS{
          gt_regs_pkg::MET_COEF_RESET[gt_regs_pkg::MET_COEF_CY_LSB+:MET_COEF_W]}};
    end else if (tpg_met_et_valid) begin
      crossing_cfg_q <= crossing_cfg;
    end
  end

  assign crossing_cfg = tpg_met_et.tag.bc0_tag ? csr_met_cfg : crossing_cfg_q;

  // the sums of the rule at full width
  gt_met_sums_t sums_ref;

  function automatic logic [MET_SUM_W-1:0] component(
      logic [NUM_TOWERS-1:0][ET_W-1:0] et, logic [NUM_TOWERS-1:0][MET_COEF_W-1:0] coef,
      logic [ET_W-1:0] min_et, logic [MET_SHIFT_W-1:0] shift, output bit saturated);
    longint total;
    longint shifted;
    total = 0;
    saturated = 1'b0;
    for (int t = 0; t < int'(NUM_TOWERS); t++) begin
      if (et[t] > min_et) begin
        total += longint'(signed'(coef[t])) * longint'(et[t]);
        saturated |= et[t] == '1 && coef[t] != '0;
      end
    end
    if (shift != '0) begin
      total += longint'(1) << (shift - 1'b1);
    end
    shifted = total >>> shift;
    if (shifted > SumMax || shifted < SumMin) begin
      saturated = 1'b1;
      shifted   = shifted > SumMax ? SumMax : SumMin;
    end
    return MET_SUM_W'(shifted);
  endfunction

  always_comb begin
    bit saturated_x;
    bit saturated_y;
    logic [MET_SUM_W-1:0] ex;
    logic [MET_SUM_W-1:0] ey;
    ex = component(tpg_met_et.et, crossing_cfg.coef_x, crossing_cfg.min_et, crossing_cfg.shift,
                   saturated_x);
    ey = component(tpg_met_et.et, crossing_cfg.coef_y, crossing_cfg.min_et, crossing_cfg.shift,
                   saturated_y);
    sums_ref = '0;
    if (crossing_cfg.enable) begin
      sums_ref.enable = 1'b1;
      sums_ref.saturated_x = saturated_x;
      sums_ref.saturated_y = saturated_y;
      sums_ref.ex = ex;
      sums_ref.ey = ey;
      for (int t = 0; t < int'(NUM_TOWERS); t++) begin
        sums_ref.error |= tpg_met_et.tower_error[t] &&
            (crossing_cfg.coef_x[t] != '0 || crossing_cfg.coef_y[t] != '0);
      end
    end
  end

  sums_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      tpg_met_et_valid |-> ##Latency met_sums.sums == $past(
      sums_ref, Latency
  ))
  else
    $error(
        "crossing %0d: sums %h, the rule gives %h",
        $sampled(
            met_sums.tag.xing
        ),
        $sampled(
            met_sums.sums
        ),
        $sampled(
            $past(sums_ref, Latency)
        )
    );

  // stage copies change only on the crossing that carries the BC0 tag
  coef_swap_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && $changed(
      {min_et_q, coef_x_q, coef_y_q}
  ) |-> $past(
      coef_load
  ))
  else $error("coefficient or threshold copy changed outside the BC0 crossing");

  sum_cfg_swap_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && $changed(
      {enable_q, shift_q}
  ) |-> $past(
      sum_cfg_load
  ))
  else $error("enable or shift copy changed outside the BC0 crossing");

  coef_loaded_a :
  assert property (@(posedge clk) disable iff (!rst_n) coef_load |=> min_et_q == $past(
      csr_met_cfg.min_et
  ) && coef_x_q == $past(
      csr_met_cfg.coef_x
  ) && coef_y_q == $past(
      csr_met_cfg.coef_y
  ));

  sum_cfg_loaded_a :
  assert property (@(posedge clk) disable iff (!rst_n) sum_cfg_load |=> enable_q == $past(
      csr_met_cfg.enable
  ) && shift_q == $past(
      csr_met_cfg.shift
  ));

endmodule

bind gt_met gt_met_chk u_gt_met_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .csr_met_cfg     (csr_met_cfg),
    .tpg_met_et      (tpg_met_et),
    .tpg_met_et_valid(tpg_met_et_valid),
    .met_sums        (met_sums),
    .met_sums_valid  (met_sums_valid),
    .coef_load       (coef_load_s0),
    .sum_cfg_load    (sum_cfg_load),
    .min_et_q        (min_et_q),
    .coef_x_q        (coef_x_q),
    .coef_y_q        (coef_y_q),
    .enable_q        (enable_q),
    .shift_q         (shift_q)
);
