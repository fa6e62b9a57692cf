module gt_rin
  import gt_pkg::*;
  import gt_rin_pkg::*;
#(
    parameter int unsigned LINK_INDEX = 0
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  gt_timing_t                                tcd_timing,
    input  logic             [       LINK_WORD_W-1:0] rl_rin_data,
    input  logic                                      rl_rin_valid,
    input  logic             [CHANNELS_PER_TOWER-1:0] csr_rin_force_mask,
    input  gt_inject_t                                csr_inject,
    output logic                                      rin_csr_inject_done,
    // slot control from the latency buffer
    input  gt_slot_bcast_t                            l1b_rin_bcast,
    input  logic                                      l1b_rin_bcast_valid,
    input  logic                                      l1b_rin_timeout,
    input  logic             [            SLOT_W-1:0] l1b_rin_timeout_slot,
    input  logic                                      evb_rin_release,
    // slot closed
    output gt_close_t                                 rin_evb_close,
    output logic                                      rin_evb_close_valid,
    // per-slot result for the block builder
    input  logic             [            SLOT_W-1:0] evb_rin_meta_slot,
    output gt_rin_meta_t                              rin_evb_meta,
    // derandomizer read, data two cycles after the grant
    input  logic                                      evb_rin_rd_req,
    input  logic             [            SLOT_W-1:0] evb_rin_rd_slot,
    input  logic             [         CHANNEL_W-1:0] evb_rin_rd_entry,
    output logic                                      rin_evb_rd_gnt,
    output logic                                      rin_evb_rd_valid,
    output gt_derand_entry_t                          rin_evb_rd_data,
    output logic                                      rin_evb_rd_double,
    output gt_rl_events_t                             rin_csr_events
);

  logic                                   tcd_resync;

  logic                                   parse_token_valid_s1;
  gt_rin_token_t                          parse_token_s1;
  logic             [    LINK_WORD_W-1:0] parse_word_s1;
  logic             [        EVENT_W-1:0] parse_event;
  logic                                   parse_stray_s1;

  logic                                   slots_target_valid;
  logic             [         SLOT_W-1:0] slots_target_slot;
  gt_rin_zs_cfg_t                         slots_target_cfg;
  gt_rin_time_cfg_t [      NUM_SLOTS-1:0] slots_time_cfg;
  logic             [      NUM_SLOTS-1:0] slots_kill;
  logic             [CHANNEL_COUNT_W-1:0] slots_listed;
  logic                                   slots_crc_error;
  logic                                   slots_length_error;
  logic                                   slots_header_mismatch;
  logic                                   slots_missing;
  logic                                   slots_timeout;

  logic             [         SLOT_W-1:0] zs_slot_s4;
  logic             [      NUM_SLOTS-1:0] zs_in_flight;
  logic                                   zs_retire_valid;
  gt_rin_retire_t                         zs_retire;
  gt_rin_totals_t                         zs_totals;

  logic                                   time_outside_s6;
  logic                                   zs_write_valid;
  gt_rin_write_t                          zs_write;

  logic                                   derand_single;
  logic                                   derand_double;

  // verilator lint_off UNUSEDSIGNAL
  // only the resync strobe of the timing is used here
  gt_timing_t                             timing;
  // verilator lint_on UNUSEDSIGNAL

  assign timing     = tcd_timing;
  assign tcd_resync = timing.resync;

  gt_rin_parse u_parse (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tcd_resync          (tcd_resync),
      .rl_rin_data         (rl_rin_data),
      .rl_rin_valid        (rl_rin_valid),
      .parse_token_valid_s1(parse_token_valid_s1),
      .parse_token_s1      (parse_token_s1),
      .parse_word_s1       (parse_word_s1),
      .parse_event         (parse_event),
      .parse_stray_s1      (parse_stray_s1)
  );

  gt_rin_slots #(
      .LINK_INDEX(LINK_INDEX)
  ) u_slots (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tcd_resync           (tcd_resync),
      .l1b_rin_bcast        (l1b_rin_bcast),
      .l1b_rin_bcast_valid  (l1b_rin_bcast_valid),
      .csr_rin_force_mask   (csr_rin_force_mask),
      .l1b_rin_timeout      (l1b_rin_timeout),
      .l1b_rin_timeout_slot (l1b_rin_timeout_slot),
      .evb_rin_release      (evb_rin_release),
      .parse_token_valid_s1 (parse_token_valid_s1),
      .parse_token_s1       (parse_token_s1),
      .parse_bunch_s1       (parse_word_s1[LENGTH_W+:BUNCH_W]),
      .parse_event          (parse_event),
      .slots_target_valid   (slots_target_valid),
      .slots_target_slot    (slots_target_slot),
      .slots_target_cfg     (slots_target_cfg),
      .slots_time_cfg       (slots_time_cfg),
      .slots_kill           (slots_kill),
      .zs_in_flight         (zs_in_flight),
      .zs_retire_valid      (zs_retire_valid),
      .zs_retire            (zs_retire),
      .zs_totals            (zs_totals),
      .rin_evb_close        (rin_evb_close),
      .rin_evb_close_valid  (rin_evb_close_valid),
      .evb_rin_meta_slot    (evb_rin_meta_slot),
      .rin_evb_meta         (rin_evb_meta),
      .slots_crc_error      (slots_crc_error),
      .slots_length_error   (slots_length_error),
      .slots_header_mismatch(slots_header_mismatch),
      .slots_missing        (slots_missing),
      .slots_timeout        (slots_timeout),
      .slots_listed         (slots_listed)
  );

  gt_rin_zs u_zs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tcd_resync          (tcd_resync),
      .parse_token_valid_s1(parse_token_valid_s1),
      .parse_token_s1      (parse_token_s1),
      .parse_word_s1       (parse_word_s1),
      .slots_target_valid  (slots_target_valid),
      .slots_target_slot   (slots_target_slot),
      .slots_target_cfg    (slots_target_cfg),
      .slots_kill          (slots_kill),
      .time_outside_s6     (time_outside_s6),
      .zs_slot_s4          (zs_slot_s4),
      .zs_in_flight        (zs_in_flight),
      .zs_retire_valid     (zs_retire_valid),
      .zs_retire           (zs_retire),
      .zs_totals           (zs_totals),
      .zs_write_valid      (zs_write_valid),
      .zs_write            (zs_write)
  );

  gt_rin_time u_time (
      .clk                 (clk),
      .rst_n               (rst_n),
      .parse_token_valid_s1(parse_token_valid_s1),
      .parse_token_s1      (parse_token_s1),
      .parse_word_s1       (parse_word_s1),
      .slots_time_cfg      (slots_time_cfg),
      .slots_target_slot   (slots_target_slot),
      .zs_slot_s4          (zs_slot_s4),
      .time_outside_s6     (time_outside_s6)
  );

  gt_rin_derand #(
      .LINK_INDEX(LINK_INDEX)
  ) u_derand (
      .clk                (clk),
      .rst_n              (rst_n),
      .zs_write_valid     (zs_write_valid),
      .zs_write           (zs_write),
      .csr_inject         (csr_inject),
      .rin_csr_inject_done(rin_csr_inject_done),
      .evb_rin_rd_req     (evb_rin_rd_req),
      .evb_rin_rd_slot    (evb_rin_rd_slot),
      .evb_rin_rd_entry   (evb_rin_rd_entry),
      .rin_evb_rd_gnt     (rin_evb_rd_gnt),
      .rin_evb_rd_valid   (rin_evb_rd_valid),
      .rin_evb_rd_data    (rin_evb_rd_data),
      .rin_evb_rd_double  (rin_evb_rd_double),
      .derand_single      (derand_single),
      .derand_double      (derand_double)
  );

  // counter pulses
  assign rin_csr_events.crc             = slots_crc_error;
  assign rin_csr_events.length          = slots_length_error;
  assign rin_csr_events.timeout         = slots_timeout;
  assign rin_csr_events.missing         = slots_missing;
  assign rin_csr_events.header_mismatch = slots_header_mismatch;
  assign rin_csr_events.stray_word      = parse_stray_s1;
  assign rin_csr_events.derand_single   = derand_single;
  assign rin_csr_events.derand_double   = derand_double;
  assign rin_csr_events.listed          = slots_listed;

endmodule
