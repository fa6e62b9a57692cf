module gt_srp_chk
  import gt_pkg::*;
// verilator lint_off UNUSEDSIGNAL
// a checker reads only the fields that it checks
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              tpg_srp_valid,
    input gt_tower_et_t                      tpg_srp_et,
    input gt_halo_t     [NUM_HALO_PORTS-1:0] srp_halo_out,
    input gt_srflags_t                       srp_l1b_flags,
    input logic                              srp_l1b_valid,
    input logic         [NUM_HALO_PORTS-1:0] srp_csr_halo_missing
);
  // verilator lint_on UNUSEDSIGNAL

  localparam int unsigned OutDelay = 2;

  // the first edge can come at time zero, before the inputs are driven
  bit started_q;
  always_ff @(posedge clk) started_q <= 1'b1;

  logic [NUM_HALO_PORTS-1:0] out_valid;
  always_comb begin
    for (int unsigned p = 0; p < NUM_HALO_PORTS; p++) begin
      out_valid[p] = srp_halo_out[p].valid;
    end
  end

  // towers that the output must show FORCED
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [NUM_TOWERS-1:0] forced_needed(gt_srflags_t flags);
    // verilator lint_on UNUSEDSIGNAL
    logic [NUM_TOWERS-1:0] needed;
    needed = '0;
    for (int t = 0; t < int'(NUM_TOWERS); t++) begin
      for (int u = 0; u < int'(NUM_TOWERS); u++) begin
        if (flags.tower_error[u] && (t / 8 - u / 8) inside {[-1 : 1]} &&
            (t % 8 - u % 8) inside {[-1 : 1]}) begin
          needed[t] = 1'b1;
        end
      end
      if (flags.halo_missing[HALO_N] && t / 8 == 0) needed[t] = 1'b1;
      if (flags.halo_missing[HALO_S] && t / 8 == 3) needed[t] = 1'b1;
      if (flags.halo_missing[HALO_E] && t % 8 == 7) needed[t] = 1'b1;
      if (flags.halo_missing[HALO_W] && t % 8 == 0) needed[t] = 1'b1;
    end
    if (flags.halo_missing[HALO_NE]) needed[7] = 1'b1;
    if (flags.halo_missing[HALO_SE]) needed[31] = 1'b1;
    if (flags.halo_missing[HALO_SW]) needed[24] = 1'b1;
    if (flags.halo_missing[HALO_NW]) needed[0] = 1'b1;
    return needed;
  endfunction

  logic [NUM_TOWERS-1:0] forced_shown;
  logic [NUM_TOWERS-1:0] flag_below_class;
  always_comb begin
    for (int unsigned t = 0; t < NUM_TOWERS; t++) begin
      forced_shown[t] = srp_l1b_flags.flag[t] == FLAG_FORCED;
      flag_below_class[t] =
          (srp_l1b_flags.class_code[t] == CLASS_HIGH && srp_l1b_flags.flag[t] < FLAG_HIGH_NB) ||
          (srp_l1b_flags.class_code[t] == CLASS_MEDIUM && srp_l1b_flags.flag[t] == FLAG_LOW) ||
          srp_l1b_flags.class_code[t] == 2'd3;
    end
  end

  valid_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> !$isunknown(
      {tpg_srp_valid, out_valid, srp_l1b_valid, srp_csr_halo_missing}
  ));

  // out words on all ports at once, a fixed time after the energies
  out_together_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> out_valid == '0 ||
      out_valid == '1)
  else $error("halo out ports not sent together");

  out_timing_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      tpg_srp_valid |-> ##OutDelay out_valid[0] &&
      srp_halo_out[0].stamp == $past(
      tpg_srp_et.tag.bunch, OutDelay
  ))
  else $error("halo out word late or with the wrong stamp");

  no_extra_out_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && out_valid[0] |-> $past(
      tpg_srp_valid, OutDelay
  ))
  else $error("halo out word without a crossing");

  for (genvar p = 1; p < NUM_HALO_PORTS; p++) begin : g_stamp
    same_stamp_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid[0] |-> srp_halo_out[p].stamp == srp_halo_out[0].stamp);
  end

  // missing-halo pulses come with the flags
  missing_with_flags_a :
  assert property (@(posedge clk) disable iff (!rst_n) srp_csr_halo_missing != '0 |-> srp_l1b_valid)
  else $error("missing-halo pulse without a lookup");

  missing_matches_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      srp_l1b_valid |-> srp_csr_halo_missing == srp_l1b_flags.halo_missing);

  // errors and missing halos widen readout
  forced_a :
  assert property (@(posedge clk) disable iff (!rst_n) srp_l1b_valid |-> (forced_needed(
      srp_l1b_flags
  ) & ~forced_shown) == '0)
  else $error("tower next to an error or a missing halo is not forced");

  class_floor_a :
  assert property (@(posedge clk) disable iff (!rst_n) srp_l1b_valid |-> flag_below_class == '0)
  else $error("flag below the tower's own class");

endmodule

bind gt_srp gt_srp_chk u_gt_srp_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .tpg_srp_valid       (tpg_srp_valid),
    .tpg_srp_et          (tpg_srp_et),
    .srp_halo_out        (srp_halo_out),
    .srp_l1b_flags       (srp_l1b_flags),
    .srp_l1b_valid       (srp_l1b_valid),
    .srp_csr_halo_missing(srp_csr_halo_missing)
);
