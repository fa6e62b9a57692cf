module gt_clu_fv
  import gt_pkg::*;
  import gt_clu_pkg::*;
(
    input logic         clk,
    input gt_clu_cfg_t  clu_cfg,
    input gt_tower_et_t et,
    input logic         et_valid,
    input gt_prim_t     prim,
    input logic         prim_valid
);

  localparam int unsigned Latency = 7;
  localparam int unsigned RowCountW = $clog2(NUM_COLS + 1);

  // reset value of CLU_SEED
  localparam logic [ET_W-1:0] SeedReset = ET_W'(256);

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;
  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  gt_candidates_t cand;
  logic           cand_valid;

  gt_clu u_clu (
      .clk               (clk),
      .rst_n             (rst_n),
      .csr_clu_cfg       (clu_cfg),
      .tpg_clu_et        (et),
      .tpg_clu_et_valid  (et_valid),
      .tpg_clu_prim      (prim),
      .tpg_clu_prim_valid(prim_valid),
      .clu_cand          (cand),
      .clu_cand_valid    (cand_valid)
  );

  // seed rule, towers outside the tile as zero
  function automatic logic [NUM_TOWERS-1:0] seeds_of(logic [NUM_TOWERS-1:0][ET_W-1:0] energy,
                                                     logic [ET_W-1:0] threshold);
    logic [NUM_TOWERS-1:0] seeds;
    logic [ET_W-1:0] other;
    int row;
    int col;
    for (int t = 0; t < int'(NUM_TOWERS); t++) begin
      seeds[t] = energy[t] > threshold;
      for (int row_step = -1; row_step <= 1; row_step++) begin
        for (int col_step = -1; col_step <= 1; col_step++) begin
          row   = t / int'(NUM_COLS) + row_step;
          col   = t % int'(NUM_COLS) + col_step;
          other = '0;
          if (row >= 0 && row < int'(NUM_ROWS) && col >= 0 && col < int'(NUM_COLS)) begin
            other = energy[row*int'(NUM_COLS)+col];
          end
          if (row_step < 0 || (row_step == 0 && col_step < 0)) begin
            seeds[t] &= energy[t] > other;
          end else if (row_step > 0 || col_step > 0) begin
            seeds[t] &= energy[t] >= other;
          end
        end
      end
    end
    return seeds;
  endfunction

  function automatic bit neighbours(int a, int b);
    int row_step;
    int col_step;
    row_step = a / int'(NUM_COLS) - b / int'(NUM_COLS);
    col_step = a % int'(NUM_COLS) - b % int'(NUM_COLS);
    return a != b && row_step >= -1 && row_step <= 1 && col_step >= -1 && col_step <= 1;
  endfunction

  // a seed with an equal neighbour after it
  function automatic bit tie_of(logic [NUM_TOWERS-1:0][ET_W-1:0] energy,
                                logic [NUM_TOWERS-1:0] seeds);
    bit tie;
    tie = 1'b0;
    for (int t = 0; t < int'(NUM_TOWERS); t++) begin
      for (int other = t + 1; other < int'(NUM_TOWERS); other++) begin
        if (neighbours(t, other)) begin
          tie |= seeds[t] && energy[t] == energy[other];
        end
      end
    end
    return tie;
  endfunction

  // Seeds before each tower as one-hot counts. Bit k of rank t is set when
  // exactly k seeds come before tower t, and rank NUM_TOWERS holds the
  // total. A count past eight leaves the rank zero. The ranks are taken
  // from at-least counts, which only grow along the towers, so that the
  // solver sees by propagation alone that no two seeds share a rank.
  typedef logic [NUM_TOWERS:0][MAX_CANDIDATES:0] ranks_t;

  function automatic ranks_t ranks_of(logic [NUM_TOWERS-1:0] seeds);
    logic [NUM_TOWERS:0][MAX_CANDIDATES+1:0] at_least;
    ranks_t ranks;
    at_least[0] = (MAX_CANDIDATES + 2)'(1);
    for (int t = 0; t < int'(NUM_TOWERS); t++) begin
      at_least[t+1] = at_least[t] | (seeds[t] ? at_least[t] << 1 : '0);
    end
    for (int t = 0; t <= int'(NUM_TOWERS); t++) begin
      ranks[t] = at_least[t][MAX_CANDIDATES:0] & ~at_least[t][MAX_CANDIDATES+1:1];
    end
    return ranks;
  endfunction

  // seeds before each tower within its own row
  function automatic logic [NUM_TOWERS-1:0][RowCountW-1:0] row_counts_of(
      logic [NUM_TOWERS-1:0] seeds);
    logic [NUM_TOWERS-1:0][RowCountW-1:0] counts;
    logic [RowCountW-1:0] count;
    count = '0;
    for (int t = 0; t < int'(NUM_TOWERS); t++) begin
      if (t % int'(NUM_COLS) == 0) begin
        count = '0;
      end
      counts[t] = count;
      count += RowCountW'(seeds[t]);
    end
    return counts;
  endfunction

  // threshold copy, loaded by the BC0-tagged crossing
  logic [ET_W-1:0] threshold_q;
  logic [ET_W-1:0] threshold;
  logic [NUM_TOWERS-1:0] seeds_in;
  ranks_t ranks_in;

  assign threshold = et_valid && et.tag.bc0_tag ? clu_cfg.seed_thr : threshold_q;
  assign seeds_in  = seeds_of(et.et, threshold);
  assign ranks_in  = ranks_of(seeds_in);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      threshold_q <= SeedReset;
    end else begin
      threshold_q <= threshold;
    end
  end

  // seeds of the crossing in each stage
  logic [Latency:1] valid_q;
  logic [Latency:1] loaded_q;
  logic [Latency:1][NUM_TOWERS-1:0] seeds_q;
  logic [Latency:1] tie_q;
  logic [Latency:0] load;

  assign load = {valid_q, et_valid};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q  <= '0;
      loaded_q <= '0;
    end else begin
      valid_q  <= load[Latency-1:0];
      loaded_q <= loaded_q | load[Latency-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (et_valid) begin
      seeds_q[1] <= seeds_in;
      tie_q[1]   <= tie_of(et.et, seeds_in);
    end
    for (int stage = 2; stage <= Latency; stage++) begin
      if (valid_q[stage-1]) begin
        seeds_q[stage] <= seeds_q[stage-1];
        tie_q[stage]   <= tie_q[stage-1];
      end
    end
  end

  // words and fine-grain bits as the compaction and the last stage take them
  gt_clu_word_t [NUM_TOWERS-1:0] word_s6_q;
  gt_clu_word_t [NUM_TOWERS-1:0] word_s7_q;
  logic [NUM_TOWERS-1:0] fine_grain_s7_q;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      word_s6_q <= u_clu.word_s5_q;
    end
    if (valid_q[6]) begin
      word_s7_q       <= word_s6_q;
      fine_grain_s7_q <= u_clu.fine_grain_q;
    end
  end

  // rank, positions in use and the tower of each position, for every stage
  ranks_t [Latency:1] ranks;
  logic [Latency:1][MAX_CANDIDATES-1:0] used;
  logic [Latency:1][MAX_CANDIDATES-1:0][NUM_TOWERS-1:0] select;
  logic [NUM_TOWERS-1:0][RowCountW-1:0] row_counts_s3;

  always_comb begin
    for (int stage = 1; stage <= Latency; stage++) begin
      ranks[stage] = ranks_of(seeds_q[stage]);
      for (int k = 0; k < int'(MAX_CANDIDATES); k++) begin
        used[stage][k] = |(ranks[stage][NUM_TOWERS] >> (k + 1));
        for (int t = 0; t < int'(NUM_TOWERS); t++) begin
          select[stage][k][t] = seeds_q[stage][t] && ranks[stage][t][k];
        end
      end
    end
    row_counts_s3 = row_counts_of(seeds_q[3]);
  end

  // valid bits and the threshold copy
  always @(posedge clk) begin
    if (rst_n) begin
      assert (u_clu.seed_thr_q == threshold_q);
      assert (u_clu.valid_s1_q == valid_q[1]);
      assert (u_clu.valid_s2_q == valid_q[2]);
      assert (u_clu.valid_s3_q == valid_q[3]);
      assert (u_clu.valid_s4_q == valid_q[4]);
      assert (u_clu.valid_s5_q == valid_q[5]);
      assert (u_clu.valid_s6_q == valid_q[6]);
      assert (u_clu.valid_s7_q == valid_q[7]);
      assert ((valid_q & ~loaded_q) == '0);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // no two seeds touch, so eight positions suffice
      assert (ranks_in[NUM_TOWERS] != '0);
      for (int a = 0; a < int'(NUM_TOWERS); a++) begin
        for (int b = 0; b < a; b++) begin
          if (neighbours(a, b)) begin
            assert (!(seeds_in[a] && seeds_in[b]));
          end
        end
      end

      // the flagged seeds follow the rule
      if (loaded_q[2]) begin
        assert (u_clu.seed_s2 == seeds_q[2]);
      end

      // lemma for k-induction
      if (loaded_q[1]) begin
        assert (seeds_of(u_clu.et_s1_q, u_clu.seed_thr_q) == seeds_q[1]);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && cand_valid) begin
      for (int count = 0; count <= int'(MAX_CANDIDATES); count++) begin
        assert ((cand.count == CAND_COUNT_W'(count)) == ranks[Latency][NUM_TOWERS][count]);
      end
      for (int k = 0; k < int'(MAX_CANDIDATES); k++) begin
        if (used[Latency][k]) begin
          // every seed once, at the number of seeds before it, in tower order
          for (int t = 0; t < int'(NUM_TOWERS); t++) begin
            assert ((cand.cand[k].tower == TOWER_W'(t)) == select[Latency][k][t]);
          end
          if (k > 0) begin
            assert (cand.cand[k].tower > cand.cand[k-1].tower);
          end

          // with the word of its own tower
          assert (cand.cand[k].isolated == word_s7_q[cand.cand[k].tower].isolated);
          assert (cand.cand[k].error == word_s7_q[cand.cand[k].tower].error);
          assert (cand.cand[k].energy == word_s7_q[cand.cand[k].tower].energy);
          assert (cand.cand[k].fine_grain == fine_grain_s7_q[cand.cand[k].tower]);
        end else begin
          assert (cand.cand[k] == '0);
        end
      end
    end
  end

  // lemmas for k-induction
  logic [5:4][CAND_COUNT_W-1:0] count_rtl;
  logic [5:4][MAX_CANDIDATES-1:0][NUM_TOWERS-1:0] select_rtl;

  assign count_rtl  = {u_clu.count_s5_q, u_clu.count_s4_q};
  assign select_rtl = {u_clu.select_s5_q, u_clu.select_s4_q};

  always @(posedge clk) begin
    if (rst_n) begin
      for (int stage = 1; stage <= Latency; stage++) begin
        assert (!loaded_q[stage] || ranks[stage][NUM_TOWERS] != '0);
      end

      if (loaded_q[3]) begin
        assert (u_clu.seed_s3_q == seeds_q[3]);
        for (int t = 0; t < int'(NUM_TOWERS); t++) begin
          assert (u_clu.row_before_s3_q[t] == row_counts_s3[t]);
        end
        for (int row = 0; row < int'(NUM_ROWS); row++) begin
          assert (u_clu.row_total_s3_q[row] == row_counts_s3[(row+1)*NUM_COLS-1] +
                  RowCountW'(seeds_q[3][(row+1)*NUM_COLS-1]));
        end
      end
      for (int stage = 4; stage <= 5; stage++) begin
        if (loaded_q[stage]) begin
          for (int count = 0; count <= int'(MAX_CANDIDATES); count++) begin
            assert ((count_rtl[stage] == CAND_COUNT_W'(count)) == ranks[stage][NUM_TOWERS][count]);
          end
          assert (select_rtl[stage] == select[stage]);
        end
      end
      for (int t = 0; t < int'(NUM_TOWERS); t++) begin
        assert (!loaded_q[5] || u_clu.word_s5_q[t].tower == TOWER_W'(t));
      end
      if (loaded_q[6]) begin
        for (int count = 0; count <= int'(MAX_CANDIDATES); count++) begin
          assert ((u_clu.count_s6_q == CAND_COUNT_W'(count)) == ranks[6][NUM_TOWERS][count]);
        end
        assert (u_clu.used_s6_q == used[6]);
        for (int k = 0; k < int'(MAX_CANDIDATES); k++) begin
          if (used[6][k]) begin
            for (int t = 0; t < int'(NUM_TOWERS); t++) begin
              assert ((u_clu.word_s6_q[k].tower == TOWER_W'(t)) == select[6][k][t]);
            end
            assert (u_clu.word_s6_q[k] == word_s6_q[u_clu.word_s6_q[k].tower]);
          end else begin
            assert (u_clu.word_s6_q[k] == '0);
          end
        end
      end
    end
  end

  // cases that the inputs reach
  always @(posedge clk) begin
    if (rst_n) begin
      cover (cand_valid && cand.count == CAND_COUNT_W'(MAX_CANDIDATES));
      cover (cand_valid && tie_q[Latency] && cand.count != '0);
      cover (cand_valid && cand.count != '0 &&
             cand.cand[cand.count-1].tower == TOWER_W'(NUM_TOWERS - 1));
      cover (cand_valid && valid_q[Latency-1] && cand.count != '0 && threshold_q != SeedReset);
    end
  end

endmodule
