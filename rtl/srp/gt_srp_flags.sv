module gt_srp_flags
  import gt_pkg::*;
  import gt_srp_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic        [NUM_HALO_PORTS-1:0]                    csr_flags_halo_enable,
    // crossing at its lookup, with the answer of every in port
    input  logic                                                lookup_flags_read,
    input  gt_classes_t                                         lookup_flags_rec,
    input  logic        [NUM_HALO_PORTS-1:0]                    port_flags_on_time,
    input  logic        [NUM_HALO_PORTS-1:0][HALO_EDGE_MAX-1:0] port_flags_edge,
    // final flags, two cycles after the lookup read
    output gt_srflags_t                                         srp_l1b_flags,
    output logic                                                srp_l1b_valid,
    output logic        [NUM_HALO_PORTS-1:0]                    srp_csr_halo_missing
);

  logic                                                valid_s1_q;
  gt_classes_t                                         rec_s1_q;
  logic        [NUM_HALO_PORTS-1:0]                    missing_s1_q;
  logic        [NUM_HALO_PORTS-1:0][HALO_EDGE_MAX-1:0] halo_high_s1_q;

  logic        [     GRID_ROWS-1:0][    GRID_COLS-1:0] high_grid_s1;
  logic        [     GRID_ROWS-1:0][    GRID_COLS-1:0] forced_grid_s1;
  logic        [    NUM_TOWERS-1:0][              1:0] flag_s1;

  logic                                                valid_s2_q;
  gt_srflags_t                                         flags_s2_q;
  logic        [NUM_HALO_PORTS-1:0]                    missing_s2_q;

  // halo verdict, disabled ports neither count nor mark
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q   <= 1'b0;
      missing_s1_q <= '0;
    end else begin
      valid_s1_q <= lookup_flags_read;
      missing_s1_q <= {NUM_HALO_PORTS{lookup_flags_read}} & csr_flags_halo_enable
          & ~port_flags_on_time;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_flags_read) begin
      rec_s1_q <= lookup_flags_rec;
      for (int unsigned p = 0; p < NUM_HALO_PORTS; p++) begin
        halo_high_s1_q[p] <= {HALO_EDGE_MAX{csr_flags_halo_enable[p]}} & port_flags_edge[p];
      end
    end
  end

  // grids of the tile and its halo positions
  always_comb begin
    high_grid_s1   = '0;
    forced_grid_s1 = '0;

    for (int unsigned r = 0; r < NUM_ROWS; r++) begin
      for (int unsigned c = 0; c < NUM_COLS; c++) begin
        high_grid_s1[r+1][c+1]   = rec_s1_q.class_code[r*NUM_COLS+c] == CLASS_HIGH;
        forced_grid_s1[r+1][c+1] = rec_s1_q.tower_error[r*NUM_COLS+c];
      end
    end

    for (int unsigned p = 0; p < NUM_HALO_PORTS; p++) begin
      for (int unsigned k = 0; k < HALO_EDGE_MAX; k++) begin
        if (k < halo_edge_width(gt_halo_dir_e'(p))) begin
          high_grid_s1[halo_grid_row(gt_halo_dir_e'(p), k)][halo_grid_col(gt_halo_dir_e'(p), k)] =
              halo_high_s1_q[p][k];
          forced_grid_s1[halo_grid_row(gt_halo_dir_e'(p), k)][halo_grid_col(gt_halo_dir_e'(p), k)] =
              missing_s1_q[p];
        end
      end
    end
  end

  // 3 x 3 dilation and flag priority
  always_comb begin
    for (int unsigned r = 0; r < NUM_ROWS; r++) begin
      for (int unsigned c = 0; c < NUM_COLS; c++) begin
        logic forced;
        logic high_near;
        forced    = 1'b0;
        high_near = 1'b0;
        for (int unsigned dr = 0; dr < 3; dr++) begin
          for (int unsigned dc = 0; dc < 3; dc++) begin
            forced |= forced_grid_s1[r+dr][c+dc];
            high_near |= high_grid_s1[r+dr][c+dc];
          end
        end
        if (forced) begin
          flag_s1[r*NUM_COLS+c] = FLAG_FORCED;
        end else if (high_near) begin
          flag_s1[r*NUM_COLS+c] = FLAG_HIGH_NB;
        end else if (rec_s1_q.class_code[r*NUM_COLS+c] == CLASS_MEDIUM) begin
          flag_s1[r*NUM_COLS+c] = FLAG_MEDIUM;
        end else begin
          flag_s1[r*NUM_COLS+c] = FLAG_LOW;
        end
      end
    end
  end

  // outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q   <= 1'b0;
      missing_s2_q <= '0;
    end else begin
      valid_s2_q   <= valid_s1_q;
      missing_s2_q <= missing_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1_q) begin
      flags_s2_q.tag          <= rec_s1_q.tag;
      flags_s2_q.halo_missing <= missing_s1_q;
      flags_s2_q.tower_error  <= rec_s1_q.tower_error;
      flags_s2_q.class_code   <= rec_s1_q.class_code;
      flags_s2_q.flag         <= flag_s1;
    end
  end

  assign srp_l1b_flags        = flags_s2_q;
  assign srp_l1b_valid        = valid_s2_q;
  assign srp_csr_halo_missing = missing_s2_q;

endmodule
