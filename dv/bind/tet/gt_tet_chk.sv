module gt_tet_chk
  import gt_pkg::*;
// verilator lint_off UNUSEDSIGNAL
// a checker reads only the fields that it checks
(
    input logic                        clk,
    input logic                        rst_n,
    input gt_tet_cfg_t                 csr_tet_cfg,
    input gt_tower_et_t                tpg_tet_et,
    input logic                        tpg_tet_valid,
    input gt_sums_t                    tet_sums,
    input logic                        tet_sums_valid,
    input logic                        offset_load,
    input logic                        window_load,
    input logic         [OFFSET_W-1:0] offset_q,
    input logic         [  TSUM_W-1:0] window_min_q,
    input logic         [  TSUM_W-1:0] window_max_q
);
  // verilator lint_on UNUSEDSIGNAL

  localparam int unsigned Latency = 5;

  // the first edge can come at time zero, before the inputs are driven
  bit started_q;
  always_ff @(posedge clk) started_q <= 1'b1;

  // quadrant sums formed apart from the adder tree
  logic [NUM_QUADRANTS-1:0][QSUM_W-1:0] quadrant_ref;
  always_comb begin
    quadrant_ref = '0;
    for (int unsigned t = 0; t < NUM_TOWERS; t++) begin
      quadrant_ref[2*((t/NUM_COLS)/2)+(t%NUM_COLS)/4] += QSUM_W'(tpg_tet_et.et[t]);
    end
  end

  valid_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> !$isunknown(
      {tpg_tet_valid, tet_sums_valid}
  ));

  input_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) tpg_tet_valid |-> !$isunknown(tpg_tet_et))
  else $error("energies unknown while valid");

  // fixed latency, one result per crossing
  latency_a :
  assert property (@(posedge clk) disable iff (!rst_n) tpg_tet_valid |-> ##Latency tet_sums_valid)
  else $error("sums missing %0d cycles after the energies", Latency);

  no_extra_sums_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && tet_sums_valid |-> $past(
      tpg_tet_valid, Latency
  ))
  else $error("sums without energies");

  tag_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      tpg_tet_valid |-> ##Latency tet_sums.tag == $past(
      tpg_tet_et.tag, Latency
  ))
  else $error("crossing tag changed in the adder tree");

  quadrant_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      tpg_tet_valid |-> ##Latency tet_sums.quadrant == $past(
      quadrant_ref, Latency
  ))
  else $error("quadrant sum differs from the sum of its towers");

  // window bits
  window_bits_a :
  assert property (@(posedge clk) disable iff (!rst_n) tet_sums_valid |->
      tet_sums.in_window == (tet_sums.above_min && !tet_sums.above_max))
  else $error("in_window is not above_min and not above_max");

  // stage copies change only on the crossing that carries the BC0 tag
  offset_swap_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && $changed(
      offset_q
  ) |-> $past(
      offset_load
  ))
  else $error("offset copy changed outside the BC0 crossing");

  window_swap_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && $changed(
      {window_min_q, window_max_q}
  ) |-> $past(
      window_load
  ))
  else $error("window copy changed outside the BC0 crossing");

  offset_loaded_a :
  assert property (@(posedge clk) disable iff (!rst_n) offset_load |=> offset_q == $past(
      csr_tet_cfg.offset
  ));

endmodule

bind gt_tet gt_tet_chk u_gt_tet_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .csr_tet_cfg   (csr_tet_cfg),
    .tpg_tet_et    (tpg_tet_et),
    .tpg_tet_valid (tpg_tet_valid),
    .tet_sums      (tet_sums),
    .tet_sums_valid(tet_sums_valid),
    .offset_load   (offset_load_s2),
    .window_load   (window_load_s3),
    .offset_q      (offset_q),
    .window_min_q  (window_min_q),
    .window_max_q  (window_max_q)
);
