module gt_tpg_tower
  import gt_pkg::*;
  import gt_tpg_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        ctl_tower_load_s6,
    input  gt_tpg_peak_t     [NUM_STRIPS-1:0]           engine_tower_peak_s6,
    // tower energies and errors, held until the next crossing
    output logic             [NUM_TOWERS-1:0][ET_W-1:0] tower_et_s7,
    output logic             [NUM_TOWERS-1:0]           tower_error_s7,
    // adjacent pairs for the fine grain
    output gt_tpg_fg_pairs_t [NUM_TOWERS-1:0]           tower_fg_pairs_s7
);

  logic [NUM_TOWERS-1:0][TOWER_SUM_W-1:0] sum_s6;
  logic [NUM_TOWERS-1:0][ET_W-1:0] et_s6;
  logic [NUM_TOWERS-1:0] error_s6;
  logic [NUM_TOWERS-1:0][SLOTS_PER_TOWER-1:0][FILT_W-1:0] peak_s6;
  gt_tpg_fg_pairs_t [NUM_TOWERS-1:0] pairs_s6;

  always_comb begin
    for (int t = 0; t < NUM_TOWERS; t++) begin
      sum_s6[t]   = '0;
      error_s6[t] = 1'b0;
      for (int k = 0; k < SLOTS_PER_TOWER; k++) begin
        sum_s6[t]   = sum_s6[t] + TOWER_SUM_W'(engine_tower_peak_s6[SLOTS_PER_TOWER*t+k].peak);
        error_s6[t] = error_s6[t] | engine_tower_peak_s6[SLOTS_PER_TOWER*t+k].error;
      end
      et_s6[t] = (sum_s6[t] > TOWER_SUM_W'({ET_W{1'b1}})) ? '1 : sum_s6[t][ET_W-1:0];

      // Adjacent pairs for the fine grain. The pairs p0 + p1 and p1 + p2
      // share p1, so p0 > p2 tells which is larger without waiting for the
      // sums, and likewise p2 > p4 for the pairs around p3.
      for (int k = 0; k < SLOTS_PER_TOWER; k++) begin
        peak_s6[t][k] = engine_tower_peak_s6[SLOTS_PER_TOWER*t+k].peak;
      end
      for (int k = 0; k < SLOTS_PER_TOWER - 1; k++) begin
        pairs_s6[t].adjacent[k] = STRIP_PAIR_W'(peak_s6[t][k]) + STRIP_PAIR_W'(peak_s6[t][k+1]);
      end
      pairs_s6[t].first_larger[0] = peak_s6[t][0] > peak_s6[t][2];
      pairs_s6[t].first_larger[1] = peak_s6[t][2] > peak_s6[t][4];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tower_et_s7    <= '0;
      tower_error_s7 <= '0;
    end else if (ctl_tower_load_s6) begin
      tower_et_s7    <= et_s6;
      tower_error_s7 <= error_s6;
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_tower_load_s6) begin
      tower_fg_pairs_s7 <= pairs_s6;
    end
  end

endmodule
