module gt_clu_chk
  import gt_pkg::*;
  import gt_clu_pkg::*;
// verilator lint_off UNUSEDSIGNAL
// a checker reads only the fields that it checks
(
    input logic                             clk,
    input logic                             rst_n,
    input gt_clu_cfg_t                      csr_clu_cfg,
    input gt_tower_et_t                     tpg_clu_et,
    input logic                             tpg_clu_et_valid,
    input gt_prim_t                         tpg_clu_prim,
    input logic                             tpg_clu_prim_valid,
    input gt_candidates_t                   clu_cand,
    input logic                             clu_cand_valid,
    input logic                             seed_load,
    input logic                             energy_load,
    input logic           [       ET_W-1:0] seed_thr_q,
    input logic           [    SHIFT_W-1:0] shift_q,
    input logic           [ISO_SCALE_W-1:0] iso_scale_q,
    input logic                             fine_grain_join,
    input gt_xing_tag_t                     fine_grain_join_tag,
    input logic           [ NUM_TOWERS-1:0] seed_flags,
    input gt_clu_word_t   [ NUM_TOWERS-1:0] tower_word,
    input logic           [ NUM_TOWERS-1:0] fine_grain_held
);
  // verilator lint_on UNUSEDSIGNAL

  localparam int unsigned Latency = 7;

  // the first edge can come at time zero, before the inputs are driven
  bit started_q;
  always_ff @(posedge clk) started_q <= 1'b1;

  function automatic bit neighbours(int unsigned a, int unsigned b);
    int row_step;
    int col_step;
    row_step = int'(a / NUM_COLS) - int'(b / NUM_COLS);
    col_step = int'(a % NUM_COLS) - int'(b % NUM_COLS);
    return row_step >= -1 && row_step <= 1 && col_step >= -1 && col_step <= 1;
  endfunction

  // Seeds formed apart from the pipeline, from the energies as they arrive
  // and the threshold that the crossing will use.
  logic [ET_W-1:0] threshold_ref;
  logic [NUM_TOWERS-1:0] seed_ref;
  logic [CAND_COUNT_W-1:0] count_ref;
  logic [MAX_CANDIDATES-1:0][TOWER_W-1:0] tower_ref;

  always_comb begin
    threshold_ref = seed_load ? csr_clu_cfg.seed_thr : seed_thr_q;
    count_ref = '0;
    tower_ref = '0;
    for (int t = 0; t < int'(NUM_TOWERS); t++) begin
      seed_ref[t] = tpg_clu_et.et[t] > threshold_ref;
      for (int other = 0; other < int'(NUM_TOWERS); other++) begin
        if (other != t && neighbours(t, other)) begin
          if (other < t) begin
            seed_ref[t] &= tpg_clu_et.et[t] > tpg_clu_et.et[other];
          end else begin
            seed_ref[t] &= tpg_clu_et.et[t] >= tpg_clu_et.et[other];
          end
        end
      end
      if (seed_ref[t] && count_ref < CAND_COUNT_W'(MAX_CANDIDATES)) begin
        tower_ref[count_ref[CAND_COUNT_W-2:0]] = TOWER_W'(t);
      end
      count_ref += CAND_COUNT_W'(seed_ref[t]);
    end
  end

  function automatic bit seeds_touch(logic [NUM_TOWERS-1:0] seeds);
    for (int a = 0; a < int'(NUM_TOWERS); a++) begin
      for (int b = 0; b < a; b++) begin
        if (seeds[a] && seeds[b] && neighbours(a, b)) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  valid_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> !$isunknown(
      {tpg_clu_et_valid, tpg_clu_prim_valid, clu_cand_valid}
  ));

  input_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) tpg_clu_et_valid |-> !$isunknown(tpg_clu_et))
  else $error("energies unknown while valid");

  output_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) clu_cand_valid |-> !$isunknown(clu_cand))
  else $error("candidates unknown while valid");

  // one crossing at a time, at a fixed latency
  input_spacing_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      tpg_clu_et_valid |=> !tpg_clu_et_valid [* CYCLES_PER_XING - 1])
  else $error("two crossings of energies within one crossing");

  latency_a :
  assert property (@(posedge clk) disable iff (!rst_n) tpg_clu_et_valid |-> ##Latency clu_cand_valid)
  else $error("candidates missing %0d cycles after the energies", Latency);

  no_extra_candidates_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && clu_cand_valid |-> $past(
      tpg_clu_et_valid, Latency
  ))
  else $error("candidates without energies");

  // tags in order
  tag_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      tpg_clu_et_valid |-> ##Latency clu_cand.tag == $past(
      tpg_clu_et.tag, Latency
  ))
  else $error("crossing tag changed in the cluster finder");

  next_crossing_a :
  assert property (@(posedge clk) disable iff (!rst_n) clu_cand_valid && $past(
      clu_cand_valid, CYCLES_PER_XING
  ) |-> clu_cand.tag.xing == $past(
      clu_cand.tag.xing, CYCLES_PER_XING
  ) + 1'b1)
  else $error("regular crossings that are not consecutive");

  // the fine-grain bits held for the last stage belong to the same crossing
  logic prim_seen_q;
  gt_xing_tag_t prim_tag_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prim_seen_q <= 1'b0;
      prim_tag_q  <= '0;
    end else if (tpg_clu_prim_valid) begin
      prim_seen_q <= 1'b1;
      prim_tag_q  <= tpg_clu_prim.tag;
    end
  end

  fine_grain_crossing_a :
  assert property (@(posedge clk) disable iff (!rst_n) fine_grain_join |->
      prim_seen_q && prim_tag_q == fine_grain_join_tag)
  else
    $error(
        "fine-grain bits of crossing %0d joined to crossing %0d",
        $sampled(
            prim_tag_q.xing
        ),
        $sampled(
            fine_grain_join_tag.xing
        )
    );

  // count, order, unused positions and spacing of the candidates
  count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      clu_cand_valid |-> clu_cand.count <= CAND_COUNT_W'(MAX_CANDIDATES))
  else $error("%0d candidates", $sampled(clu_cand.count));

  for (genvar k = 0; k < MAX_CANDIDATES; k++) begin : g_position
    unused_zero_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        clu_cand_valid && CAND_COUNT_W'(k) >= clu_cand.count |-> clu_cand.cand[k] == '0)
    else $error("position %0d beyond the count is not zero", k);

    if (k > 0) begin : g_after
      ascending_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          clu_cand_valid && CAND_COUNT_W'(k) < clu_cand.count |->
          clu_cand.cand[k].tower > clu_cand.cand[k-1].tower)
      else $error("position %0d out of tower order", k);
    end

    for (genvar j = 0; j < k; j++) begin : g_pair
      apart_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          clu_cand_valid && CAND_COUNT_W'(k) < clu_cand.count |->
          !neighbours(
          32'(clu_cand.cand[k].tower), 32'(clu_cand.cand[j].tower)
      ))
      else $error("candidates %0d and %0d are neighbours", j, k);
    end

    edge_not_isolated_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        clu_cand_valid && CAND_COUNT_W'(k) < clu_cand.count &&
        !interior(
        32'(clu_cand.cand[k].tower)
    ) |-> !clu_cand.cand[k].isolated)
    else $error("edge tower %0d isolated", $sampled(clu_cand.cand[k].tower));

    seed_tower_a :
    assert property (@(posedge clk) disable iff (!rst_n) tpg_clu_et_valid |-> ##Latency
        CAND_COUNT_W'(k) >= clu_cand.count || clu_cand.cand[k].tower == $past(
        tower_ref[k], Latency
    ))
    else $error("position %0d holds a tower that is not the seed of the rule", k);
  end

  seed_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      tpg_clu_et_valid |-> ##Latency clu_cand.count == $past(
      count_ref, Latency
  ))
  else $error("candidate count differs from the seeds of the rule");

  // seed rule on the flagged seeds, which never touch
  seed_rule_a :
  assert property (@(posedge clk) disable iff (!rst_n) tpg_clu_et_valid |-> ##2 seed_flags == $past(
      seed_ref, 2
  ))
  else $error("flagged seeds %h differ from the rule", $sampled(seed_flags));

  logic seeds_fit;
  assign seeds_fit = !seeds_touch(seed_flags) && $countones(seed_flags) <= MAX_CANDIDATES;

  seeds_apart_a :
  assert property (@(posedge clk) disable iff (!rst_n) tpg_clu_et_valid |-> ##2 seeds_fit)
  else $error("flagged seeds %h touch or need more than eight positions", $sampled(seed_flags));

  // A listed candidate carries the word that stage 5 formed for its tower
  // and the fine-grain bit held for the last stage. The copies are taken
  // every cycle, two and one cycles before the output.
  gt_clu_word_t [NUM_TOWERS-1:0] word_d1_q;
  gt_clu_word_t [NUM_TOWERS-1:0] word_d2_q;
  logic [NUM_TOWERS-1:0] fine_grain_d1_q;

  always_ff @(posedge clk) begin
    word_d1_q       <= tower_word;
    word_d2_q       <= word_d1_q;
    fine_grain_d1_q <= fine_grain_held;
  end

  for (genvar k = 0; k < MAX_CANDIDATES; k++) begin : g_word
    word_carried_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        clu_cand_valid && CAND_COUNT_W'(k) < clu_cand.count |->
        clu_cand.cand[k].isolated == word_d2_q[clu_cand.cand[k].tower].isolated &&
        clu_cand.cand[k].error == word_d2_q[clu_cand.cand[k].tower].error &&
        clu_cand.cand[k].energy == word_d2_q[clu_cand.cand[k].tower].energy &&
        clu_cand.cand[k].fine_grain == fine_grain_d1_q[clu_cand.cand[k].tower])
    else
      $error(
          "position %0d does not carry the word of tower %0d", k, $sampled(clu_cand.cand[k].tower)
      );
  end

  // error and saturation over the in-tile 3 x 3 of each listed seed
  logic [NUM_TOWERS-1:0] block_error_ref;
  logic [NUM_TOWERS-1:0] block_saturated_ref;
  logic [Latency-1:0][NUM_TOWERS-1:0] block_error_q;
  logic [Latency-1:0][NUM_TOWERS-1:0] block_saturated_q;

  always_comb begin
    for (int t = 0; t < int'(NUM_TOWERS); t++) begin
      block_error_ref[t] = 1'b0;
      block_saturated_ref[t] = 1'b0;
      for (int other = 0; other < int'(NUM_TOWERS); other++) begin
        if (neighbours(t, other)) begin
          block_error_ref[t] |= tpg_clu_et.tower_error[other];
          block_saturated_ref[t] |= tpg_clu_et.et[other] == '1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    block_error_q     <= {block_error_q[Latency-2:0], block_error_ref};
    block_saturated_q <= {block_saturated_q[Latency-2:0], block_saturated_ref};
  end

  for (genvar k = 0; k < MAX_CANDIDATES; k++) begin : g_block
    block_error_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        clu_cand_valid && CAND_COUNT_W'(k) < clu_cand.count |->
        clu_cand.cand[k].error == block_error_q[Latency-1][clu_cand.cand[k].tower])
    else $error("position %0d error bit is not that of its 3 x 3", k);

    block_saturated_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        clu_cand_valid && CAND_COUNT_W'(k) < clu_cand.count &&
        block_saturated_q[Latency-1][clu_cand.cand[k].tower] |->
        clu_cand.cand[k].energy == '1)
    else $error("position %0d has a saturated tower in its 3 x 3 below full scale", k);
  end

  // stage copies change only on the crossing that carries the BC0 tag
  seed_swap_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && $changed(
      seed_thr_q
  ) |-> $past(
      seed_load
  ))
  else $error("seed threshold copy changed outside the BC0 crossing");

  energy_swap_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && $changed(
      {shift_q, iso_scale_q}
  ) |-> $past(
      energy_load
  ))
  else $error("shift or isolation copy changed outside the BC0 crossing");

  seed_loaded_a :
  assert property (@(posedge clk) disable iff (!rst_n) seed_load |=> seed_thr_q == $past(
      csr_clu_cfg.seed_thr
  ));

  energy_loaded_a :
  assert property (@(posedge clk) disable iff (!rst_n) energy_load |=> shift_q == $past(
      csr_clu_cfg.shift
  ) && iso_scale_q == ISO_SCALE_W'(1 << ISO_FRAC_W) - ISO_SCALE_W'($past(
      csr_clu_cfg.iso_frac
  )));

endmodule

bind gt_clu gt_clu_chk u_gt_clu_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .csr_clu_cfg        (csr_clu_cfg),
    .tpg_clu_et         (tpg_clu_et),
    .tpg_clu_et_valid   (tpg_clu_et_valid),
    .tpg_clu_prim       (tpg_clu_prim),
    .tpg_clu_prim_valid (tpg_clu_prim_valid),
    .clu_cand           (clu_cand),
    .clu_cand_valid     (clu_cand_valid),
    .seed_load          (seed_load_s0),
    .energy_load        (energy_load_s2),
    .seed_thr_q         (seed_thr_q),
    .shift_q            (shift_q),
    .iso_scale_q        (iso_scale_q),
    .fine_grain_join    (valid_s6_q),
    .fine_grain_join_tag(tag_s6_q),
    .seed_flags         (seed_s2),
    .tower_word         (word_s5_q),
    .fine_grain_held    (fine_grain_q)
);
