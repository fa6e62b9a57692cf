module gt_ldq_cov
  import gt_pkg::*;
#(
    parameter int unsigned BUFFER_BEATS = LDQ_BUFFER_BEATS
)
// verilator lint_off UNUSEDSIGNAL
// a cover module reads only the fields that its points watch
(
    input logic                         clk,
    input logic                         rst_n,
    input gt_ldq_cfg_t                  csr_ldq_cfg,
    input logic                         csr_ldq_cfg_write,
    input logic                         tap_valid_q,
    input logic                         tap_header_q,
    input logic                         tap_last_q,
    input logic        [    BEAT_W-1:0] tap_data_q,
    input logic                         admit_writer_keep,
    input logic                         admit_writer_odd,
    input logic                         read_slot_q,
    input logic                         writer_ram_request,
    input logic                         ram_writer_grant,
    input logic                         reader_ram_read,
    input logic                         reader_admit_release,
    input logic                         ldq_axis_tlast,
    input logic                         ldq_axis_tvalid,
    input logic                         ldq_axis_tready,
    input logic        [LDQ_FILL_W-1:0] ldq_csr_fill,
    input logic                         ldq_csr_dropped
);

  localparam int unsigned FillW = LDQ_FILL_W + 1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic                                 decide;
  logic                                 admitted;
  logic                                 physics;
  logic            [      FRAG_LEN_W:0] reserve_beats;
  logic            [         FillW-1:0] fill_after;
  logic                                 close;
  logic                                 port_take;

  logic            [               1:0] waiting_q;
  logic                                 enabled_q;
  logic                                 last_taken_q;
  logic            [      FRAG_LEN_W:0] copy_beats_q;
  logic            [    FRAG_LEN_W-1:0] copy_length_q;
  logic            [LDQ_PRESCALE_W-1:0] normals_q;

  // header fields
  gt_frag_header_t                      header;

  assign header = tap_data_q;

  assign decide = tap_valid_q && tap_header_q;
  assign admitted = decide && admit_writer_keep;
  assign physics = header.event_type == EVENT_NORMAL && !header.status.calibration;
  assign reserve_beats = (FRAG_LEN_W + 1)'(header.length) + (FRAG_LEN_W + 1)'(header.length[0]);
  assign fill_after = FillW'(ldq_csr_fill) + FillW'(reserve_beats);
  assign close = admit_writer_keep && (admit_writer_odd || tap_last_q);
  assign port_take = ldq_axis_tvalid && ldq_axis_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q     <= '0;
      enabled_q     <= 1'b0;
      last_taken_q  <= 1'b0;
      copy_beats_q  <= '0;
      copy_length_q <= '0;
      normals_q     <= '0;
    end else begin
      waiting_q    <= waiting_q + 2'(close) - 2'(ram_writer_grant);
      enabled_q    <= csr_ldq_cfg.enable;
      last_taken_q <= port_take && ldq_axis_tlast;
      if (admit_writer_keep) begin
        copy_beats_q <= tap_header_q ? (FRAG_LEN_W + 1)'(1) : copy_beats_q + 1'b1;
        if (tap_header_q) begin
          copy_length_q <= header.length;
        end
      end
      if (decide && physics) begin
        normals_q <= (csr_ldq_cfg_write ? '0 : normals_q) + 1'b1;
      end else if (csr_ldq_cfg_write) begin
        normals_q <= '0;
      end
    end
  end

  // admission
  c_drop :
  cover property (ldq_csr_dropped);
  c_exact_room :
  cover property (admitted && fill_after == FillW'(BUFFER_BEATS));
  c_one_beat_over :
  cover property (decide && !admit_writer_keep && fill_after == FillW'(BUFFER_BEATS + 2)
                  && header.length[0]);
  c_fill_full :
  cover property (ldq_csr_fill == LDQ_FILL_W'(BUFFER_BEATS));
  c_full_stalled :
  cover property (ldq_csr_fill == LDQ_FILL_W'(BUFFER_BEATS) && ldq_axis_tvalid && !ldq_axis_tready);
  c_truncated_copy :
  cover property (admit_writer_keep && tap_last_q && !tap_header_q
                  && copy_beats_q + 1'b1 < (FRAG_LEN_W + 1)'(copy_length_q));
  c_release_at_admit :
  cover property (admitted && reader_admit_release);

  // selection
  c_decided_at_write :
  cover property (decide && csr_ldq_cfg_write);
  c_enable_cleared_queued :
  cover property (csr_ldq_cfg_write && enabled_q && !csr_ldq_cfg.enable
                  && ldq_axis_tvalid && !ldq_axis_tready);
  c_prescale_wrap :
  cover property (decide && physics && !csr_ldq_cfg_write && csr_ldq_cfg.prescale > 1
                  && normals_q == csr_ldq_cfg.prescale);

  // pair writes
  c_trailer_closes_pair :
  cover property (close && !admit_writer_odd);
  c_two_pairs_waiting :
  cover property (waiting_q == 2'd2);
  c_write_in_read_slot :
  cover property (ram_writer_grant && read_slot_q);
  c_write_waits_for_read :
  cover property (writer_ram_request && reader_ram_read);

  // local port
  c_back_to_back_fragments :
  cover property (last_taken_q && port_take);
  c_port_stalled :
  cover property (ldq_axis_tvalid && !ldq_axis_tready);

  // word of the pair at the port
  logic       stalled;
  logic [2:0] pair_word_q;

  assign stalled = ldq_axis_tvalid && !ldq_axis_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_word_q <= '0;
    end else if (port_take) begin
      pair_word_q <= ldq_axis_tlast ? '0 : pair_word_q + 1'b1;
    end
  end

  // reads waiting at the port while the writer stores a pair
  c_write_stalled_pair_start :
  cover property (ram_writer_grant && stalled && pair_word_q == '0);
  c_write_stalled_inside_pair :
  cover property (ram_writer_grant && stalled && pair_word_q != '0);
  c_ready_at_write :
  cover property (ram_writer_grant && port_take && $past(stalled));
  c_ready_toggling :
  cover property (port_take && $past(stalled) && $past(port_take, 2));

endmodule

bind gt_ldq gt_ldq_cov #(
    .BUFFER_BEATS(BUFFER_BEATS)
) u_gt_ldq_cov (
    .clk                 (clk),
    .rst_n               (rst_n),
    .csr_ldq_cfg         (csr_ldq_cfg),
    .csr_ldq_cfg_write   (csr_ldq_cfg_write),
    .tap_valid_q         (tap_valid_q),
    .tap_header_q        (tap_header_q),
    .tap_last_q          (tap_last_q),
    .tap_data_q          (tap_data_q),
    .admit_writer_keep   (admit_writer_keep),
    .admit_writer_odd    (admit_writer_odd),
    .read_slot_q         (read_slot_q),
    .writer_ram_request  (writer_ram_request),
    .ram_writer_grant    (ram_writer_grant),
    .reader_ram_read     (reader_ram_read),
    .reader_admit_release(reader_admit_release),
    .ldq_axis_tlast      (ldq_axis_tlast),
    .ldq_axis_tvalid     (ldq_axis_tvalid),
    .ldq_axis_tready     (ldq_axis_tready),
    .ldq_csr_fill        (ldq_csr_fill),
    .ldq_csr_dropped     (ldq_csr_dropped)
);
