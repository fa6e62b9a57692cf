module gt_tpg_tower
  import gt_pkg::*;
  import gt_tpg_pkg::*;
(
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      ctl_tower_load_s6,
    input  gt_tpg_peak_t [NUM_STRIPS-1:0]                             engine_tower_peak_s6,
    // tower energies and errors, held until the next crossing
    output logic         [NUM_TOWERS-1:0][ET_W-1:0]                   tower_et_s7,
    output logic         [NUM_TOWERS-1:0]                             tower_error_s7,
    // best pair of the lower and of the upper three slots
    output logic         [NUM_TOWERS-1:0][     1:0][STRIP_PAIR_W-1:0] tower_fg_pair_s7
);

  logic [NUM_TOWERS-1:0][TOWER_SUM_W-1:0] sum_s6;
  logic [NUM_TOWERS-1:0][ET_W-1:0] et_s6;
  logic [NUM_TOWERS-1:0] error_s6;
  logic [NUM_TOWERS-1:0][SLOTS_PER_TOWER-2:0][STRIP_PAIR_W-1:0] adjacent_s6;
  logic [NUM_TOWERS-1:0][1:0][STRIP_PAIR_W-1:0] pair_s6;

  always_comb begin
    for (int t = 0; t < NUM_TOWERS; t++) begin
      sum_s6[t]   = '0;
      error_s6[t] = 1'b0;
      for (int k = 0; k < SLOTS_PER_TOWER; k++) begin
        sum_s6[t]   = sum_s6[t] + TOWER_SUM_W'(engine_tower_peak_s6[SLOTS_PER_TOWER*t+k].peak);
        error_s6[t] = error_s6[t] | engine_tower_peak_s6[SLOTS_PER_TOWER*t+k].error;
      end
      et_s6[t] = (sum_s6[t] > TOWER_SUM_W'({ET_W{1'b1}})) ? '1 : sum_s6[t][ET_W-1:0];

      // adjacent pairs, reduced to two here and to one in the fine-grain stage
      for (int k = 0; k < SLOTS_PER_TOWER - 1; k++) begin
        adjacent_s6[t][k] = STRIP_PAIR_W'(engine_tower_peak_s6[SLOTS_PER_TOWER*t+k].peak) +
            STRIP_PAIR_W'(engine_tower_peak_s6[SLOTS_PER_TOWER*t+k+1].peak);
      end
      pair_s6[t][0] = (adjacent_s6[t][0] > adjacent_s6[t][1]) ? adjacent_s6[t][0] :
          adjacent_s6[t][1];
      pair_s6[t][1] = (adjacent_s6[t][2] > adjacent_s6[t][3]) ? adjacent_s6[t][2] :
          adjacent_s6[t][3];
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
      tower_fg_pair_s7 <= pair_s6;
    end
  end

endmodule
