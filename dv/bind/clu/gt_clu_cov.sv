module gt_clu_cov
  import gt_pkg::*;
  import gt_clu_pkg::*;
// verilator lint_off UNUSEDSIGNAL
// a cover module reads only the fields that its points watch
(
    input logic                                       clk,
    input logic                                       rst_n,
    input gt_clu_cfg_t                                csr_clu_cfg,
    input gt_candidates_t                             clu_cand,
    input logic                                       clu_cand_valid,
    input logic                                       seed_load,
    input logic                                       energy_load,
    input logic           [       ET_W-1:0]           seed_thr_q,
    input logic           [    SHIFT_W-1:0]           shift_q,
    input logic           [ISO_SCALE_W-1:0]           iso_scale_q,
    input logic           [ NUM_TOWERS-1:0][ET_W-1:0] et_s1_q,
    input logic                                       valid_s2_q,
    input logic           [ NUM_TOWERS-1:0]           local_max_s2_q,
    input logic           [ NUM_TOWERS-1:0]           seed_s2,
    input logic           [ NUM_TOWERS-1:0]           saturated3_s2_q,
    input logic           [ NUM_TOWERS-1:0]           error3_s2_q,
    input logic                                       valid_s4_q,
    input logic           [ NUM_TOWERS-1:0]           seed_s3_q,
    input gt_clu_word_t   [ NUM_TOWERS-1:0]           word_s4
);
  // verilator lint_on UNUSEDSIGNAL

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic bit on_corner(int unsigned t);
    return (t / NUM_COLS == 0 || t / NUM_COLS == NUM_ROWS - 1)
        && (t % NUM_COLS == 0 || t % NUM_COLS == NUM_COLS - 1);
  endfunction

  // The energies of a crossing stay in the input registers until the next
  // crossing arrives, so the points of stages 2 and 4 can read them.
  logic [NUM_TOWERS-1:0] equal_after;
  logic [NUM_TOWERS-1:0] plateau;
  logic [NUM_TOWERS-1:0] at_threshold;
  logic [NUM_TOWERS-1:0] above_threshold;
  logic [NUM_TOWERS-1:0] edge_seed;
  logic [NUM_TOWERS-1:0] corner_seed;
  logic [NUM_TOWERS-1:0] corner_hit;

  always_comb begin
    for (int unsigned t = 0; t < NUM_TOWERS; t++) begin
      equal_after[t] = 1'b0;
      for (int unsigned d = 0; d < NUM_BEFORE; d++) begin
        if (tower_at(t, -before_row(d), -before_col(d)) >= 0) begin
          equal_after[t] |= et_s1_q[t] == et_s1_q[tower_at(t, -before_row(d), -before_col(d))];
        end
      end

      plateau[t] = 1'b0;
      if (tower_at(t, 1, 1) >= 0) begin
        plateau[t] = et_s1_q[t] == et_s1_q[tower_at(t, 0, 1)] &&
            et_s1_q[t] == et_s1_q[tower_at(t, 1, 0)] && et_s1_q[t] == et_s1_q[tower_at(t, 1, 1)];
      end

      at_threshold[t] = local_max_s2_q[t] && et_s1_q[t] == seed_thr_q;
      above_threshold[t] = seed_s2[t] && et_s1_q[t] == seed_thr_q + 1'b1;
      edge_seed[t] = seed_s2[t] && !interior(t) && !on_corner(t);
      corner_seed[t] = seed_s2[t] && on_corner(t);
    end
  end

  // An isolated seed that a core of the seed and its largest edge neighbour
  // would have left not isolated.
  always_comb begin
    for (int unsigned t = 0; t < NUM_TOWERS; t++) begin
      logic [CLUSTER_SUM_W-1:0] cluster;
      logic [ET_W-1:0] edge_largest;
      cluster = '0;
      edge_largest = '0;
      for (int row_step = -1; row_step <= 1; row_step++) begin
        for (int col_step = -1; col_step <= 1; col_step++) begin
          if (tower_at(t, row_step, col_step) >= 0) begin
            cluster += CLUSTER_SUM_W'(et_s1_q[tower_at(t, row_step, col_step)]);
            if ((row_step == 0) != (col_step == 0) && et_s1_q[tower_at(
                    t, row_step, col_step
                )] > edge_largest) begin
              edge_largest = et_s1_q[tower_at(t, row_step, col_step)];
            end
          end
        end
      end
      corner_hit[t] = interior(t) && seed_s3_q[t] && word_s4[t].isolated &&
          ISO_PRODUCT_W'(iso_scale_q) * ISO_PRODUCT_W'(cluster) >=
          ISO_PRODUCT_W'({CLUSTER_SUM_W'(et_s1_q[t]) + CLUSTER_SUM_W'(edge_largest), 8'b0});
    end
  end

  // directed cases
  c_equal_neighbours :
  cover property (valid_s2_q && |(seed_s2 & equal_after));
  c_flat_plateau :
  cover property (valid_s2_q && |(seed_s2 & plateau));
  c_eight_seeds :
  cover property (clu_cand_valid && clu_cand.count == CAND_COUNT_W'(MAX_CANDIDATES));
  c_edge_seed :
  cover property (valid_s2_q && |edge_seed);
  c_corner_seed :
  cover property (valid_s2_q && |corner_seed);
  c_corner_hit_isolated :
  cover property (valid_s4_q && |corner_hit);
  c_seed_at_threshold :
  cover property (valid_s2_q && |at_threshold);
  c_seed_above_threshold :
  cover property (valid_s2_q && |above_threshold);
  c_error_in_cluster :
  cover property (valid_s2_q && |(seed_s2 & error3_s2_q));
  c_saturated_tower :
  cover property (valid_s2_q && |(seed_s2 & saturated3_s2_q));
  c_settings_change_at_bc0 :
  cover property ((seed_load && csr_clu_cfg.seed_thr != seed_thr_q) || (energy_load && (
      csr_clu_cfg.shift != shift_q ||
      ISO_SCALE_W'(1 << ISO_FRAC_W) - ISO_SCALE_W'(csr_clu_cfg.iso_frac) != iso_scale_q)));

endmodule

bind gt_clu gt_clu_cov u_gt_clu_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .csr_clu_cfg    (csr_clu_cfg),
    .clu_cand       (clu_cand),
    .clu_cand_valid (clu_cand_valid),
    .seed_load      (seed_load_s0),
    .energy_load    (energy_load_s2),
    .seed_thr_q     (seed_thr_q),
    .shift_q        (shift_q),
    .iso_scale_q    (iso_scale_q),
    .et_s1_q        (et_s1_q),
    .valid_s2_q     (valid_s2_q),
    .local_max_s2_q (local_max_s2_q),
    .seed_s2        (seed_s2),
    .saturated3_s2_q(saturated3_s2_q),
    .error3_s2_q    (error3_s2_q),
    .valid_s4_q     (valid_s4_q),
    .seed_s3_q      (seed_s3_q),
    .word_s4        (word_s4)
);
