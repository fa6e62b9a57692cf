module gt_srp
  import gt_pkg::*;
  import gt_srp_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  gt_srp_cfg_t                       csr_srp_cfg,
    input  logic         [   ORBIT_LEN_W-1:0] csr_srp_orbit_len,
    input  gt_tower_et_t                      tpg_srp_et,
    input  logic                              tpg_srp_valid,
    // halo ports, index by gt_halo_dir_e, edge bits from bit 0
    // verilator lint_off UNUSEDSIGNAL
    // edge bits past a port's width are not used
    input  gt_halo_t     [NUM_HALO_PORTS-1:0] halo_srp_in,
    // verilator lint_on UNUSEDSIGNAL
    output gt_halo_t     [NUM_HALO_PORTS-1:0] srp_halo_out,
    // final flags at the halo deadline
    output gt_srflags_t                       srp_l1b_flags,
    output logic                              srp_l1b_valid,
    output logic         [NUM_HALO_PORTS-1:0] srp_csr_halo_missing
);

  gt_classes_t                                              class_lookup_rec;
  logic                                                     class_lookup_valid;
  gt_srp_halo_ref_t                                         class_port_ref;

  logic                                                     lookup_read;
  gt_classes_t                                              lookup_rec;

  logic             [NUM_HALO_PORTS-1:0]                    port_on_time;
  logic             [NUM_HALO_PORTS-1:0][HALO_EDGE_MAX-1:0] port_edge;

  // classes and out words
  gt_srp_class u_class (
      .clk                (clk),
      .rst_n              (rst_n),
      .csr_class_low_thr  (csr_srp_cfg.low_thr),
      .csr_class_high_thr (csr_srp_cfg.high_thr),
      .csr_class_orbit_len(csr_srp_orbit_len),
      .tpg_class_et       (tpg_srp_et),
      .tpg_class_valid    (tpg_srp_valid),
      .class_lookup_rec   (class_lookup_rec),
      .class_lookup_valid (class_lookup_valid),
      .class_halo_out     (srp_halo_out),
      .class_port_ref     (class_port_ref)
  );

  // crossings waiting for their deadline
  gt_srp_lookup u_lookup (
      .clk                (clk),
      .rst_n              (rst_n),
      .csr_lookup_deadline(csr_srp_cfg.halo_deadline),
      .class_lookup_rec   (class_lookup_rec),
      .class_lookup_valid (class_lookup_valid),
      .lookup_read        (lookup_read),
      .lookup_rec         (lookup_rec)
  );

  // halo in ports
  for (genvar p = 0; p < NUM_HALO_PORTS; p++) begin : g_port
    localparam int unsigned EdgeW = halo_edge_width(gt_halo_dir_e'(p));

    logic [EdgeW-1:0] edge_bits;

    gt_srp_halo_port #(
        .EDGE_W(EdgeW)
    ) u_port (
        .clk                (clk),
        .rst_n              (rst_n),
        .halo_port_valid    (halo_srp_in[p].valid),
        .halo_port_stamp    (halo_srp_in[p].stamp),
        .halo_port_edge     (halo_srp_in[p].edge_bits[EdgeW-1:0]),
        .class_port_ref     (class_port_ref),
        .lookup_port_read   (lookup_read),
        .lookup_port_bunch  (lookup_rec.tag.bunch),
        .lookup_port_index  (lookup_rec.tag.xing[HALO_INDEX_W-1:0]),
        .port_lookup_on_time(port_on_time[p]),
        .port_lookup_edge   (edge_bits)
    );

    assign port_edge[p] = HALO_EDGE_MAX'(edge_bits);
  end

  // dilation and flags
  gt_srp_flags u_flags (
      .clk                  (clk),
      .rst_n                (rst_n),
      .csr_flags_halo_enable(csr_srp_cfg.halo_enable),
      .lookup_flags_read    (lookup_read),
      .lookup_flags_rec     (lookup_rec),
      .port_flags_on_time   (port_on_time),
      .port_flags_edge      (port_edge),
      .srp_l1b_flags        (srp_l1b_flags),
      .srp_l1b_valid        (srp_l1b_valid),
      .srp_csr_halo_missing (srp_csr_halo_missing)
  );

endmodule
