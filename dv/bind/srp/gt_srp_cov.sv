module gt_srp_cov
  import gt_pkg::*;
// verilator lint_off UNUSEDSIGNAL
// a cover module reads only the fields that its points watch
(
    input logic                             clk,
    input logic                             rst_n,
    input gt_srp_cfg_t                      csr_srp_cfg,
    input gt_halo_t    [NUM_HALO_PORTS-1:0] halo_srp_in,
    input logic                             lookup_read,
    input gt_classes_t                      lookup_rec,
    input logic        [NUM_HALO_PORTS-1:0] port_on_time,
    input gt_srflags_t                      srp_l1b_flags,
    input logic                             srp_l1b_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [NUM_HALO_PORTS-1:0]              looked_up;
  logic [NUM_HALO_PORTS-1:0]              on_time;
  logic [NUM_HALO_PORTS-1:0]              missing;
  logic [NUM_HALO_PORTS-1:0]              late;
  logic [NUM_HALO_PORTS-1:0]              missed_q;
  logic [NUM_HALO_PORTS-1:0][BUNCH_W-1:0] missed_bunch_q;
  logic [               3:0]              flag_seen;

  // lookups of enabled ports
  assign looked_up = {NUM_HALO_PORTS{lookup_read}} & csr_srp_cfg.halo_enable;
  assign on_time   = looked_up & port_on_time;
  assign missing   = looked_up & ~port_on_time;

  // A word is late when it arrives for the bunch whose lookup last found it missing.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      missed_q <= '0;
    end else begin
      for (int port = 0; port < NUM_HALO_PORTS; port++) begin
        if (missing[port]) begin
          missed_q[port] <= 1'b1;
        end else if (on_time[port]) begin
          missed_q[port] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < NUM_HALO_PORTS; port++) begin
      if (missing[port]) begin
        missed_bunch_q[port] <= lookup_rec.tag.bunch;
      end
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_HALO_PORTS; port++) begin
      late[port] = missed_q[port] && halo_srp_in[port].valid
          && halo_srp_in[port].stamp == missed_bunch_q[port];
    end
  end

  // halo ports, three points each
  `define GT_SRP_COV_PORT(name, port) \
  c_halo_``name``_on_time : cover property (on_time[port]); \
  c_halo_``name``_late : cover property (late[port]); \
  c_halo_``name``_missing : cover property (missing[port]);

  `GT_SRP_COV_PORT(n, HALO_N)
  `GT_SRP_COV_PORT(ne, HALO_NE)
  `GT_SRP_COV_PORT(e, HALO_E)
  `GT_SRP_COV_PORT(se, HALO_SE)
  `GT_SRP_COV_PORT(s, HALO_S)
  `GT_SRP_COV_PORT(sw, HALO_SW)
  `GT_SRP_COV_PORT(w, HALO_W)
  `GT_SRP_COV_PORT(nw, HALO_NW)

  `undef GT_SRP_COV_PORT

  // selective-readout flags
  always_comb begin
    flag_seen = '0;
    for (int tower = 0; tower < NUM_TOWERS; tower++) begin
      flag_seen[srp_l1b_flags.flag[tower]] = 1'b1;
    end
  end

  c_flag_low :
  cover property (srp_l1b_valid && flag_seen[FLAG_LOW]);
  c_flag_medium :
  cover property (srp_l1b_valid && flag_seen[FLAG_MEDIUM]);
  c_flag_high_nb :
  cover property (srp_l1b_valid && flag_seen[FLAG_HIGH_NB]);
  c_flag_forced :
  cover property (srp_l1b_valid && flag_seen[FLAG_FORCED]);

endmodule

bind gt_srp gt_srp_cov u_gt_srp_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .csr_srp_cfg  (csr_srp_cfg),
    .halo_srp_in  (halo_srp_in),
    .lookup_read  (lookup_read),
    .lookup_rec   (lookup_rec),
    .port_on_time (port_on_time),
    .srp_l1b_flags(srp_l1b_flags),
    .srp_l1b_valid(srp_l1b_valid)
);
