module gt_tpg_compress
  import gt_pkg::*;
  import gt_tpg_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      ctl_compress_valid_s7,
    input  logic                                      ctl_compress_valid_s8,
    input  logic                                      ctl_compress_valid_s9,
    input  logic                                      ctl_compress_valid_s10,
    input  logic                                      ctl_compress_valid_s11,
    input  gt_segment_t [NUM_SEGMENTS-1:0]            cfg_compress_segment_s7,
    input  logic        [  NUM_TOWERS-1:0][ ET_W-1:0] tower_et_s7,
    // held until the next crossing
    output logic        [  NUM_TOWERS-1:0][CET_W-1:0] compress_prim_cet_s12
);

  // Every register here is loaded once per crossing and crossings come at
  // least 8 cycles apart, so later stages read Et, the settings and the base
  // from earlier registers directly instead of carrying copies.
  logic [NUM_TOWERS-1:0][NUM_SEGMENTS-1:0] qualify_s7;
  logic [NUM_TOWERS-1:0][NUM_SEGMENTS-1:0] chosen_s7;
  logic [NUM_TOWERS-1:0][NUM_SEGMENTS-1:0] chosen_s8;
  gt_segment_t [NUM_TOWERS-1:0] segment_s8;
  logic [NUM_TOWERS-1:0][ET_W-1:0] offset_s8;
  logic [NUM_TOWERS-1:0][ET_W-1:0] offset_s9;
  logic [NUM_TOWERS-1:0][SLOPE_W-1:0] slope_s9;
  logic [NUM_TOWERS-1:0][CET_W-1:0] base_s9;
  logic [NUM_TOWERS-1:0][ET_PARTS-1:0][SLOPE_PARTS-1:0][CMP_PART_W-1:0] part_s9;
  logic [NUM_TOWERS-1:0][ET_PARTS-1:0][SLOPE_PARTS-1:0][CMP_PART_W-1:0] part_s10;
  logic [NUM_TOWERS-1:0][CMP_PRODUCT_W-1:0] product_s10;
  logic [NUM_TOWERS-1:0][CMP_PRODUCT_W-1:0] product_s11;
  logic [NUM_TOWERS-1:0][CMP_SUM_W-1:0] sum_s11;
  logic [NUM_TOWERS-1:0][CET_W-1:0] cet_s11;

  // Parallel compare against every start, and the highest qualifying
  // segment. With none, the select gives base and slope zero and so cet zero.
  always_comb begin
    for (int t = 0; t < NUM_TOWERS; t++) begin
      for (int j = 0; j < NUM_SEGMENTS; j++) begin
        qualify_s7[t][j] = cfg_compress_segment_s7[j].start <= tower_et_s7[t];
      end
      for (int j = 0; j < NUM_SEGMENTS; j++) begin
        chosen_s7[t][j] = qualify_s7[t][j] && (qualify_s7[t] >> (j + 1)) == '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_compress_valid_s7) begin
      chosen_s8 <= chosen_s7;
    end
  end

  // segment select and offset
  always_comb begin
    for (int t = 0; t < NUM_TOWERS; t++) begin
      segment_s8[t] = '0;
      for (int j = 0; j < NUM_SEGMENTS; j++) begin
        segment_s8[t] |= cfg_compress_segment_s7[j] & {$bits(gt_segment_t) {chosen_s8[t][j]}};
      end
      offset_s8[t] = tower_et_s7[t] - segment_s8[t].start;
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_compress_valid_s8) begin
      offset_s9 <= offset_s8;
      for (int t = 0; t < NUM_TOWERS; t++) begin
        slope_s9[t] <= segment_s8[t].slope;
        base_s9[t]  <= segment_s8[t].base;
      end
    end
  end

  // The product is formed from bytes of the offset times nibbles of the
  // slope, and the next stage adds them, so neither stage holds a whole
  // multiply.
  always_comb begin
    for (int t = 0; t < NUM_TOWERS; t++) begin
      for (int m = 0; m < ET_PARTS; m++) begin
        for (int k = 0; k < SLOPE_PARTS; k++) begin
          part_s9[t][m][k] = CMP_PART_W'(offset_s9[t][ET_PART_W*m+:ET_PART_W]) *
              CMP_PART_W'(slope_s9[t][SLOPE_PART_W*k+:SLOPE_PART_W]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_compress_valid_s9) begin
      part_s10 <= part_s9;
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TOWERS; t++) begin
      product_s10[t] = '0;
      for (int m = 0; m < ET_PARTS; m++) begin
        for (int k = 0; k < SLOPE_PARTS; k++) begin
          product_s10[t] += CMP_PRODUCT_W'(part_s10[t][m][k]) << (ET_PART_W * m + SLOPE_PART_W * k);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_compress_valid_s10) begin
      product_s11 <= product_s10;
    end
  end

  // base and saturation
  always_comb begin
    for (int t = 0; t < NUM_TOWERS; t++) begin
      sum_s11[t] = CMP_SUM_W'(base_s9[t]) + CMP_SUM_W'(product_s11[t][CMP_PRODUCT_W-1:SLOPE_FRAC]);
      if (sum_s11[t] > CMP_SUM_W'({CET_W{1'b1}})) begin
        cet_s11[t] = '1;
      end else begin
        cet_s11[t] = sum_s11[t][CET_W-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compress_prim_cet_s12 <= '0;
    end else if (ctl_compress_valid_s11) begin
      compress_prim_cet_s12 <= cet_s11;
    end
  end

endmodule
