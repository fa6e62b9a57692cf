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
  localparam int unsigned PartialsPerQuadrant = 2;
  localparam int unsigned PartialW = ET_W + 2;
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

  logic                                                                    valid_s1_q;
  logic                                                                    valid_s2_q;
  logic                                                                    valid_s3_q;
  logic                                                                    valid_s4_q;
  logic                                                                    valid_s5_q;

  gt_xing_tag_t                                                            tag_s1_q;
  gt_xing_tag_t                                                            tag_s2_q;
  gt_xing_tag_t                                                            tag_s3_q;
  gt_xing_tag_t                                                            tag_s4_q;

  logic         [NUM_QUADRANTS-1:0][PartialsPerQuadrant-1:0][PartialW-1:0] partial_s1_d;
  logic         [NUM_QUADRANTS-1:0][PartialsPerQuadrant-1:0][PartialW-1:0] partial_s1_q;
  logic         [NUM_QUADRANTS-1:0][             QSUM_W-1:0]               quadrant_s2_q;
  logic         [NUM_QUADRANTS-1:0][             QSUM_W-1:0]               quadrant_s3_q;
  logic         [NUM_QUADRANTS-1:0][             QSUM_W-1:0]               quadrant_s4_q;
  logic         [    RawTotalW-1:0]                                        raw_total_s3_q;

  logic         [     OFFSET_W-1:0]                                        offset_q;
  logic         [     OFFSET_W-1:0]                                        offset_s3;
  logic         [        DiffW-1:0]                                        diff_s3;
  logic         [       TSUM_W-1:0]                                        total_s3;
  logic         [       TSUM_W-1:0]                                        total_s4_q;

  logic         [       TSUM_W-1:0]                                        window_min_q;
  logic         [       TSUM_W-1:0]                                        window_max_q;
  logic         [       TSUM_W-1:0]                                        window_min_s4;
  logic         [       TSUM_W-1:0]                                        window_max_s4;
  logic                                                                    offset_load_s3;
  logic                                                                    window_load_s4;

  gt_sums_t                                                                sums_s5_q;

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

  // four-tower partial sums
  always_comb begin
    for (int unsigned q = 0; q < NUM_QUADRANTS; q++) begin
      for (int unsigned p = 0; p < PartialsPerQuadrant; p++) begin
        partial_s1_d[q][p] = '0;
        for (int unsigned m = 0; m < TowersPerQuadrant / PartialsPerQuadrant; m++) begin
          partial_s1_d[q][p] += PartialW
              '(tpg_tet_et.et[quadrant_tower(q, p*(TowersPerQuadrant/PartialsPerQuadrant)+m)]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tpg_tet_valid) begin
      partial_s1_q <= partial_s1_d;
      tag_s1_q     <= tpg_tet_et.tag;
    end
  end

  // quadrant sums
  always_ff @(posedge clk) begin
    if (valid_s1_q) begin
      for (int unsigned q = 0; q < NUM_QUADRANTS; q++) begin
        quadrant_s2_q[q] <= QSUM_W'(partial_s1_q[q][0]) + QSUM_W'(partial_s1_q[q][1]);
      end
      tag_s2_q <= tag_s1_q;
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

  // offset and clamp
  assign offset_load_s3 = valid_s3_q && tag_s3_q.bc0_tag;
  assign offset_s3 = offset_load_s3 ? csr_tet_cfg.offset : offset_q;
  assign diff_s3 = DiffW'(raw_total_s3_q) - DiffW'($signed(offset_s3));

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
    end else if (offset_load_s3) begin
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
  assign window_load_s4 = valid_s4_q && tag_s4_q.bc0_tag;
  assign window_min_s4  = window_load_s4 ? csr_tet_cfg.window_min : window_min_q;
  assign window_max_s4  = window_load_s4 ? csr_tet_cfg.window_max : window_max_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_min_q <= WindowMinReset;
      window_max_q <= WindowMaxReset;
    end else if (window_load_s4) begin
      window_min_q <= csr_tet_cfg.window_min;
      window_max_q <= csr_tet_cfg.window_max;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4_q) begin
      sums_s5_q.tag       <= tag_s4_q;
      sums_s5_q.quadrant  <= quadrant_s4_q;
      sums_s5_q.total     <= total_s4_q;
      sums_s5_q.above_min <= total_s4_q > window_min_s4;
      sums_s5_q.above_max <= total_s4_q > window_max_s4;
      sums_s5_q.in_window <= (total_s4_q > window_min_s4) && !(total_s4_q > window_max_s4);
    end
  end

  assign tet_sums       = sums_s5_q;
  assign tet_sums_valid = valid_s5_q;

endmodule
