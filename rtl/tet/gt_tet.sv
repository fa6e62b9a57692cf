module gt_tet
  import gt_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  gt_tet_cfg_t  csr_tet_cfg,
    // verilator lint_off UNUSEDSIGNAL
    // tower error bits are not summed
    input  gt_tower_et_t tpg_tet_et,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         tpg_tet_valid,
    output gt_sums_t     tet_sums,
    output logic         tet_sums_valid
);

  localparam int unsigned TowersPerQuadrant = NUM_TOWERS / NUM_QUADRANTS;
  localparam int unsigned QuadrantCols = NUM_COLS / 2;
  localparam int unsigned PairsPerQuadrant = TowersPerQuadrant / 2;
  localparam int unsigned PairW = ET_W + 1;
  localparam int unsigned RawTotalW = QSUM_W + 2;
  localparam int unsigned DiffW = OFFSET_W + 1;
  localparam logic [TSUM_W-1:0] TotalMax = '1;

  // register reset values of TET_OFFSET, TET_MIN and TET_MAX
  localparam logic [OFFSET_W-1:0] OffsetReset = '0;
  localparam logic [TSUM_W-1:0] WindowMinReset = '0;
  localparam logic [TSUM_W-1:0] WindowMaxReset = '1;

  // tower t of quadrant q, member m: rows 2(q/2) and 2(q/2)+1, columns 4(q%2) to 4(q%2)+3
  function automatic int unsigned quadrant_tower(int unsigned quadrant, int unsigned member);
    int unsigned row;
    int unsigned col;
    row = 2 * (quadrant / 2) + member / QuadrantCols;
    col = QuadrantCols * (quadrant % 2) + member % QuadrantCols;
    return row * NUM_COLS + col;
  endfunction

  logic                                                              valid_s1_q;
  logic                                                              valid_s2_q;
  logic                                                              valid_s3_q;
  logic                                                              valid_s4_q;
  logic                                                              valid_s5_q;

  gt_xing_tag_t                                                      tag_s1_q;
  gt_xing_tag_t                                                      tag_s2_q;
  gt_xing_tag_t                                                      tag_s3_q;
  gt_xing_tag_t                                                      tag_s4_q;

  logic         [NUM_QUADRANTS-1:0][PairsPerQuadrant-1:0][PairW-1:0] pair_s1_d;
  logic         [NUM_QUADRANTS-1:0][PairsPerQuadrant-1:0][PairW-1:0] pair_s1_q;
  logic         [NUM_QUADRANTS-1:0][          QSUM_W-1:0]            quadrant_s2_d;
  logic         [NUM_QUADRANTS-1:0][          QSUM_W-1:0]            quadrant_s2_q;
  logic         [NUM_QUADRANTS-1:0][          QSUM_W-1:0]            quadrant_s3_q;
  logic         [NUM_QUADRANTS-1:0][          QSUM_W-1:0]            quadrant_s4_q;
  logic         [    RawTotalW-1:0]                                  raw_total_s3_q;

  logic         [     OFFSET_W-1:0]                                  offset_q;
  logic         [        DiffW-1:0]                                  diff_s3;
  logic         [       TSUM_W-1:0]                                  total_s3;
  logic         [       TSUM_W-1:0]                                  total_s4_q;

  logic         [       TSUM_W-1:0]                                  window_min_q;
  logic         [       TSUM_W-1:0]                                  window_max_q;
  logic                                                              offset_load_s2;
  logic                                                              window_load_s3;

  gt_sums_t                                                          sums_s5_q;

  // valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
      valid_s3_q <= 1'b0;
      valid_s4_q <= 1'b0;
      valid_s5_q <= 1'b0;
    end else begin
      valid_s1_q <= tpg_tet_valid;
      valid_s2_q <= valid_s1_q;
      valid_s3_q <= valid_s2_q;
      valid_s4_q <= valid_s3_q;
      valid_s5_q <= valid_s4_q;
    end
  end

  // Two-tower sums first. The energies reach many readers in the primitive
  // generator, so only a short add follows them here.
  always_comb begin
    for (int unsigned q = 0; q < NUM_QUADRANTS; q++) begin
      for (int unsigned p = 0; p < PairsPerQuadrant; p++) begin
        pair_s1_d[q][p] = PairW'(tpg_tet_et.et[quadrant_tower(q, 2*p)]) +
            PairW'(tpg_tet_et.et[quadrant_tower(q, 2*p+1)]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tpg_tet_valid) begin
      pair_s1_q <= pair_s1_d;
      tag_s1_q  <= tpg_tet_et.tag;
    end
  end

  // quadrant sums
  always_comb begin
    for (int unsigned q = 0; q < NUM_QUADRANTS; q++) begin
      quadrant_s2_d[q] = '0;
      for (int unsigned p = 0; p < PairsPerQuadrant; p++) begin
        quadrant_s2_d[q] += QSUM_W'(pair_s1_q[q][p]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1_q) begin
      quadrant_s2_q <= quadrant_s2_d;
      tag_s2_q      <= tag_s1_q;
    end
  end

  // raw total
  always_ff @(posedge clk) begin
    if (valid_s2_q) begin
      raw_total_s3_q <= RawTotalW'(quadrant_s2_q[0]) + RawTotalW'(quadrant_s2_q[1])
          + RawTotalW'(quadrant_s2_q[2]) + RawTotalW'(quadrant_s2_q[3]);
      quadrant_s3_q <= quadrant_s2_q;
      tag_s3_q <= tag_s2_q;
    end
  end

  // The offset and window copies are loaded as the tagged crossing enters
  // the stage before the one that uses them, so no select sits in front of
  // the subtract and the compares. The crossing ahead of it has already
  // left the using stage by then.
  assign offset_load_s2 = valid_s2_q && tag_s2_q.bc0_tag;
  assign window_load_s3 = valid_s3_q && tag_s3_q.bc0_tag;

  // offset and clamp
  assign diff_s3 = DiffW'(raw_total_s3_q) - DiffW'($signed(offset_q));

  always_comb begin
    if (diff_s3[DiffW-1]) begin
      total_s3 = '0;
    end else if (diff_s3[DiffW-2:TSUM_W] != '0) begin
      total_s3 = TotalMax;
    end else begin
      total_s3 = diff_s3[TSUM_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_q <= OffsetReset;
    end else if (offset_load_s2) begin
      offset_q <= csr_tet_cfg.offset;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3_q) begin
      total_s4_q    <= total_s3;
      quadrant_s4_q <= quadrant_s3_q;
      tag_s4_q      <= tag_s3_q;
    end
  end

  // window bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_min_q <= WindowMinReset;
      window_max_q <= WindowMaxReset;
    end else if (window_load_s3) begin
      window_min_q <= csr_tet_cfg.window_min;
      window_max_q <= csr_tet_cfg.window_max;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4_q) begin
      sums_s5_q.tag       <= tag_s4_q;
      sums_s5_q.quadrant  <= quadrant_s4_q;
      sums_s5_q.total     <= total_s4_q;
      sums_s5_q.above_min <= total_s4_q > window_min_q;
      sums_s5_q.above_max <= total_s4_q > window_max_q;
      sums_s5_q.in_window <= (total_s4_q > window_min_q) && !(total_s4_q > window_max_q);
    end
  end

  assign tet_sums       = sums_s5_q;
  assign tet_sums_valid = valid_s5_q;

endmodule
