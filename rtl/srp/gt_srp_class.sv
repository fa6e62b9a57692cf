module gt_srp_class
  import gt_pkg::*;
  import gt_srp_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic             [    NUM_TOWERS-1:0][ET_W-1:0] csr_class_low_thr,
    input  logic             [    NUM_TOWERS-1:0][ET_W-1:0] csr_class_high_thr,
    input  logic             [   ORBIT_LEN_W-1:0]           csr_class_orbit_len,
    input  gt_tower_et_t                                    tpg_class_et,
    input  logic                                            tpg_class_valid,
    // classes of the aligned crossing, one cycle after the energies
    output gt_classes_t                                     class_lookup_rec,
    output logic                                            class_lookup_valid,
    // out words, two cycles after the energies
    output gt_halo_t         [NUM_HALO_PORTS-1:0]           class_halo_out,
    // reference of the in ports, loaded with the out words
    output gt_srp_halo_ref_t                                class_port_ref
);

  // register reset value of SRP_THR LOW and HIGH
  localparam logic [ET_W-1:0] ThresholdReset = '1;

  logic             [    NUM_TOWERS-1:0][ET_W-1:0] low_thr_q;
  logic             [    NUM_TOWERS-1:0][ET_W-1:0] high_thr_q;
  logic             [    NUM_TOWERS-1:0][ET_W-1:0] low_thr_s0;
  logic             [    NUM_TOWERS-1:0][ET_W-1:0] high_thr_s0;
  logic                                            thr_load_s0;

  logic             [    NUM_TOWERS-1:0][     1:0] class_s0;
  gt_classes_t                                     classes_s1_q;
  logic                                            valid_s1_q;

  logic             [    NUM_TOWERS-1:0]           interest_s1;
  gt_halo_t         [NUM_HALO_PORTS-1:0]           halo_out_s2_q;

  logic             [   ORBIT_LEN_W-1:0]           half_below;
  logic             [   ORBIT_LEN_W-1:0]           half_above;
  gt_srp_halo_ref_t                                port_ref_s2_q;

  // threshold stage copies, swapped by the crossing that carries the BC0 tag
  assign thr_load_s0 = tpg_class_valid && tpg_class_et.tag.bc0_tag;
  assign low_thr_s0  = thr_load_s0 ? csr_class_low_thr : low_thr_q;
  assign high_thr_s0 = thr_load_s0 ? csr_class_high_thr : high_thr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_thr_q  <= {NUM_TOWERS{ThresholdReset}};
      high_thr_q <= {NUM_TOWERS{ThresholdReset}};
    end else if (thr_load_s0) begin
      low_thr_q  <= csr_class_low_thr;
      high_thr_q <= csr_class_high_thr;
    end
  end

  // classes
  always_comb begin
    for (int unsigned t = 0; t < NUM_TOWERS; t++) begin
      if (tpg_class_et.et[t] > high_thr_s0[t]) begin
        class_s0[t] = CLASS_HIGH;
      end else if (tpg_class_et.et[t] > low_thr_s0[t]) begin
        class_s0[t] = CLASS_MEDIUM;
      end else begin
        class_s0[t] = CLASS_LOW;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= tpg_class_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (tpg_class_valid) begin
      classes_s1_q.tag         <= tpg_class_et.tag;
      classes_s1_q.tower_error <= tpg_class_et.tower_error;
      classes_s1_q.class_code  <= class_s0;
    end
  end

  // out words, high towers and towers in error
  always_comb begin
    for (int unsigned t = 0; t < NUM_TOWERS; t++) begin
      interest_s1[t] = classes_s1_q.class_code[t] == CLASS_HIGH || classes_s1_q.tower_error[t];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halo_out_s2_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_HALO_PORTS; p++) begin
        halo_out_s2_q[p].valid <= valid_s1_q;
        if (valid_s1_q) begin
          halo_out_s2_q[p].stamp <= classes_s1_q.tag.bunch;
          for (int unsigned k = 0; k < HALO_EDGE_MAX; k++) begin
            if (k < halo_edge_width(gt_halo_dir_e'(p))) begin
              halo_out_s2_q[p].edge_bits[k] <= interest_s1[halo_out_tower(gt_halo_dir_e'(p), k)];
            end else begin
              halo_out_s2_q[p].edge_bits[k] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // in-port reference, nearest crossing within half an orbit either way
  assign half_below = csr_class_orbit_len >> 1;
  assign half_above = csr_class_orbit_len - half_below;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_ref_s2_q <= '0;
    end else if (valid_s1_q) begin
      port_ref_s2_q.offset <= classes_s1_q.tag.xing[HALO_INDEX_W-1:0]
          - classes_s1_q.tag.bunch[HALO_INDEX_W-1:0];
      port_ref_s2_q.orbit_mod <= csr_class_orbit_len[HALO_INDEX_W-1:0];
      port_ref_s2_q.upper <= (BUNCH_W + 1)'(classes_s1_q.tag.bunch) + (BUNCH_W + 1)'(half_above);
      if (ORBIT_LEN_W'(classes_s1_q.tag.bunch) >= half_below) begin
        port_ref_s2_q.lower <= classes_s1_q.tag.bunch - BUNCH_W'(half_below);
      end else begin
        port_ref_s2_q.lower <= '0;
      end
    end
  end

  assign class_lookup_rec   = classes_s1_q;
  assign class_lookup_valid = valid_s1_q;
  assign class_halo_out     = halo_out_s2_q;
  assign class_port_ref     = port_ref_s2_q;

endmodule
