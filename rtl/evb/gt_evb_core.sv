module gt_evb_core
  import gt_pkg::*;
  import gt_evb_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  gt_timing_t                                         tcd_timing,
    input  gt_readout_cfg_t                                    csr_readout_cfg,
    // slot broadcast, for the channel timing of each slot
    // verilator lint_off UNUSEDSIGNAL
    // only the slot and the timing mode are used here
    input  gt_slot_bcast_t                                     l1b_rin_bcast,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                               l1b_rin_bcast_valid,
    // readout inputs
    input  gt_close_t        [   NUM_LINKS-1:0]                rin_evb_close,
    input  logic             [   NUM_LINKS-1:0]                rin_evb_close_valid,
    output logic             [NUM_BUILDERS-1:0][   SLOT_W-1:0] evb_rin_meta_slot,
    input  gt_rin_meta_t     [   NUM_LINKS-1:0]                rin_evb_meta,
    output logic             [   NUM_LINKS-1:0]                evb_rin_rd_req,
    output logic             [   NUM_LINKS-1:0][   SLOT_W-1:0] evb_rin_rd_slot,
    output logic             [   NUM_LINKS-1:0][CHANNEL_W-1:0] evb_rin_rd_entry,
    input  logic             [   NUM_LINKS-1:0]                rin_evb_rd_gnt,
    // verilator lint_off UNUSEDSIGNAL
    // data is taken by the grant's own two-cycle pipeline, the valid is checked by assertion
    input  logic             [   NUM_LINKS-1:0]                rin_evb_rd_valid,
    // the channel index and forced bit of an entry are not part of the block
    input  gt_derand_entry_t [   NUM_LINKS-1:0]                rin_evb_rd_data,
    // verilator lint_on UNUSEDSIGNAL
    input  logic             [   NUM_LINKS-1:0]                rin_evb_rd_double,
    // slot release
    output logic                                               evb_release,
    // to the output handler
    output gt_decision_t                                       build_out_decision,
    output logic                                               build_out_decision_valid,
    output logic                                               build_out_timing,
    input  logic                                               out_build_decision_pop,
    output logic             [NUM_BUILDERS-1:0]                build_out_len_valid,
    output logic             [NUM_BUILDERS-1:0][          7:0] build_out_len,
    input  logic             [NUM_BUILDERS-1:0]                out_build_len_pop,
    output logic             [NUM_BUILDERS-1:0]                build_out_beat_valid,
    output logic             [NUM_BUILDERS-1:0][   BEAT_W-1:0] build_out_beat,
    input  logic             [NUM_BUILDERS-1:0]                out_build_beat_ready,
    // status
    output logic             [   BLOCK_PTR_W:0]                evb_occupancy,
    output logic                                               evb_csr_reject
);

  logic                                              tcd_resync;
  logic                                              cycle_odd_q;

  logic                                              slots_filter_valid;
  logic         [      SLOT_W-1:0]                   slots_filter_slot;
  gt_evb_part_t [NUM_BUILDERS-1:0]                   slots_filter_part;
  logic                                              slots_filter_incomplete;
  logic                                              filter_slots_decide;
  logic         [      SLOT_W-1:0]                   filter_slots_slot;
  logic                                              filter_slots_reject;
  logic         [NUM_BUILDERS-1:0]                   build_slots_pass;
  logic         [NUM_BUILDERS-1:0][      SLOT_W-1:0] build_slots_pass_slot;
  logic         [   NUM_SLOTS-1:0][   NUM_LINKS-1:0] slots_build_closed;
  logic         [   NUM_SLOTS-1:0]                   slots_build_decided;
  logic         [   NUM_SLOTS-1:0]                   slots_build_reject;
  logic         [   NUM_SLOTS-1:0][NUM_BUILDERS-1:0] slots_build_passed;

  logic         [NUM_BUILDERS-1:0][   BLOCK_PTR_W:0] fifo_occupancy;
  logic         [   BLOCK_PTR_W:0]                   pair_fullest            [2];
  logic         [   BLOCK_PTR_W:0]                   occupancy_q;

  logic         [   NUM_SLOTS-1:0]                   slot_timing_q;
  logic         [   NUM_SLOTS-1:0]                   slot_calibration_q;

  // verilator lint_off UNUSEDSIGNAL
  // only the resync strobe of the timing is used here
  gt_timing_t                                        timing;
  // verilator lint_on UNUSEDSIGNAL

  assign timing = tcd_timing;
  assign tcd_resync = timing.resync;

  // even cycles write the block FIFOs, odd cycles read them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_odd_q <= 1'b0;
    end else begin
      cycle_odd_q <= !cycle_odd_q;
    end
  end

  // Channel timing and calibration of each slot, written on the edge at which
  // the readout inputs open the slot, so no close of the slot can come before
  // them. The decision queue carries the timing bit on to the output handler,
  // which may send the fragment after the slot is released and reused.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_timing_q      <= '0;
      slot_calibration_q <= '0;
    end else if (l1b_rin_bcast_valid) begin
      slot_timing_q[l1b_rin_bcast.slot]      <= l1b_rin_bcast.time_cfg.mode != TIME_OFF;
      slot_calibration_q[l1b_rin_bcast.slot] <= l1b_rin_bcast.calibration;
    end
  end

  gt_evb_slots u_slots (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .tcd_resync             (tcd_resync),
      .rin_evb_close          (rin_evb_close),
      .rin_evb_close_valid    (rin_evb_close_valid),
      .slots_filter_valid     (slots_filter_valid),
      .slots_filter_slot      (slots_filter_slot),
      .slots_filter_part      (slots_filter_part),
      .slots_filter_incomplete(slots_filter_incomplete),
      .filter_slots_decide    (filter_slots_decide),
      .filter_slots_slot      (filter_slots_slot),
      .filter_slots_reject    (filter_slots_reject),
      .build_slots_pass       (build_slots_pass),
      .build_slots_pass_slot  (build_slots_pass_slot),
      .slots_build_closed     (slots_build_closed),
      .slots_build_decided    (slots_build_decided),
      .slots_build_reject     (slots_build_reject),
      .slots_build_passed     (slots_build_passed),
      .evb_release            (evb_release)
  );

  gt_evb_filter u_filter (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .tcd_resync              (tcd_resync),
      .csr_readout_cfg         (csr_readout_cfg),
      .slots_filter_valid      (slots_filter_valid),
      .slots_filter_slot       (slots_filter_slot),
      .slots_filter_part       (slots_filter_part),
      .slots_filter_incomplete (slots_filter_incomplete),
      .bcast_filter_timing     (slot_timing_q),
      .bcast_filter_calibration(slot_calibration_q),
      .filter_slots_decide     (filter_slots_decide),
      .filter_slots_slot       (filter_slots_slot),
      .filter_slots_reject     (filter_slots_reject),
      .build_out_decision      (build_out_decision),
      .build_out_decision_valid(build_out_decision_valid),
      .build_out_timing        (build_out_timing),
      .out_build_decision_pop  (out_build_decision_pop),
      .evb_csr_reject          (evb_csr_reject)
  );

  // one builder and block FIFO per row
  for (genvar builder = 0; builder < NUM_BUILDERS; builder++) begin : g_builder
    localparam int unsigned FirstLink = builder * LINKS_PER_BUILDER;

    logic [        NUM_SLOTS-1:0][LINKS_PER_BUILDER-1:0]             closed;
    logic [        NUM_SLOTS-1:0]                                    passed;
    logic [LINKS_PER_BUILDER-1:0][      ENTRY_WORDS-1:0][WORD_W-1:0] rd_words;
    logic [      BLOCK_PTR_W-1:0]                                    fifo_build_base;
    logic                                                            fifo_build_room;
    logic [      BLOCK_LEN_W-1:0]                                    build_fifo_len;
    logic                                                            build_fifo_reserve;
    logic                                                            build_fifo_publish;
    logic                                                            build_fifo_abort;
    logic                                                            build_fifo_write;
    logic [        ROW_PTR_W-1:0]                                    build_fifo_write_row;
    logic [            ROW_W-1:0]                                    build_fifo_write_data;

    for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
      assign closed[slot] = slots_build_closed[slot][FirstLink+:LINKS_PER_BUILDER];
      assign passed[slot] = slots_build_passed[slot][builder];
    end

    for (genvar link = 0; link < LINKS_PER_BUILDER; link++) begin : g_link
      assign rd_words[link] = rin_evb_rd_data[FirstLink+link].samples;
    end

    gt_evb_build #(
        .BUILDER(builder)
    ) u_build (
        .clk                  (clk),
        .rst_n                (rst_n),
        .tcd_resync           (tcd_resync),
        .cycle_odd            (cycle_odd_q),
        .slots_build_closed   (closed),
        .slots_build_passed   (passed),
        .slots_build_decided  (slots_build_decided),
        .slots_build_reject   (slots_build_reject),
        .bcast_build_timing   (slot_timing_q),
        .build_slots_pass     (build_slots_pass[builder]),
        .build_slots_pass_slot(build_slots_pass_slot[builder]),
        .evb_rin_meta_slot    (evb_rin_meta_slot[builder]),
        .rin_evb_meta         (rin_evb_meta[FirstLink+:LINKS_PER_BUILDER]),
        .evb_rin_rd_req       (evb_rin_rd_req[FirstLink+:LINKS_PER_BUILDER]),
        .evb_rin_rd_slot      (evb_rin_rd_slot[FirstLink+:LINKS_PER_BUILDER]),
        .evb_rin_rd_entry     (evb_rin_rd_entry[FirstLink+:LINKS_PER_BUILDER]),
        .rin_evb_rd_gnt       (rin_evb_rd_gnt[FirstLink+:LINKS_PER_BUILDER]),
        .rin_evb_rd_words     (rd_words),
        .rin_evb_rd_double    (rin_evb_rd_double[FirstLink+:LINKS_PER_BUILDER]),
        .fifo_build_base      (fifo_build_base),
        .fifo_build_room      (fifo_build_room),
        .build_fifo_len       (build_fifo_len),
        .build_fifo_reserve   (build_fifo_reserve),
        .build_fifo_publish   (build_fifo_publish),
        .build_fifo_abort     (build_fifo_abort),
        .build_fifo_write     (build_fifo_write),
        .build_fifo_write_row (build_fifo_write_row),
        .build_fifo_write_data(build_fifo_write_data)
    );

    gt_evb_fifo u_fifo (
        .clk                  (clk),
        .rst_n                (rst_n),
        .tcd_resync           (tcd_resync),
        .cycle_odd            (cycle_odd_q),
        .fifo_build_base      (fifo_build_base),
        .fifo_build_room      (fifo_build_room),
        .build_fifo_len       (build_fifo_len),
        .build_fifo_reserve   (build_fifo_reserve),
        .build_fifo_publish   (build_fifo_publish),
        .build_fifo_abort     (build_fifo_abort),
        .build_fifo_write     (build_fifo_write),
        .build_fifo_write_row (build_fifo_write_row),
        .build_fifo_write_data(build_fifo_write_data),
        .build_out_len_valid  (build_out_len_valid[builder]),
        .build_out_len        (build_out_len[builder]),
        .out_build_len_pop    (out_build_len_pop[builder]),
        .build_out_beat_valid (build_out_beat_valid[builder]),
        .build_out_beat       (build_out_beat[builder]),
        .out_build_beat_ready (out_build_beat_ready[builder]),
        .fifo_occupancy       (fifo_occupancy[builder])
    );
  end

  // fullest block FIFO
  for (genvar pair = 0; pair < 2; pair++) begin : g_pair
    assign pair_fullest[pair] = fifo_occupancy[2*pair] > fifo_occupancy[2*pair+1] ?
        fifo_occupancy[2*pair] : fifo_occupancy[2*pair+1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q <= '0;
    end else begin
      occupancy_q <= pair_fullest[0] > pair_fullest[1] ? pair_fullest[0] : pair_fullest[1];
    end
  end

  assign evb_occupancy = occupancy_q;

endmodule
