module gt_evb_out_chk
  import gt_pkg::*;
// verilator lint_off UNUSEDSIGNAL
// a checker reads only the fields that it checks
(
    input logic                                         clk,
    input logic                                         rst_n,
    input gt_timing_t                                   tcd_timing,
    input gt_frag_desc_t                                l1b_evb_desc,
    input logic                                         l1b_evb_desc_valid,
    input logic                                         evb_l1b_desc_pop,
    input logic                                         build_out_decision_valid,
    input logic                                         build_out_timing,
    input logic                                         out_build_decision_pop,
    input logic          [NUM_BUILDERS-1:0]             build_out_len_valid,
    input logic          [NUM_BUILDERS-1:0][       7:0] build_out_len,
    input logic          [NUM_BUILDERS-1:0]             out_build_len_pop,
    input logic          [NUM_BUILDERS-1:0]             build_out_beat_valid,
    input logic          [NUM_BUILDERS-1:0][BEAT_W-1:0] build_out_beat,
    input logic          [NUM_BUILDERS-1:0]             out_build_beat_ready,
    input logic          [      BEAT_W-1:0]             m_axis_tdata,
    input logic          [  BEAT_BYTES-1:0]             m_axis_tkeep,
    input logic                                         m_axis_tlast,
    input logic                                         m_axis_tvalid,
    input logic                                         m_axis_tready
);
  // verilator lint_on UNUSEDSIGNAL

  localparam int unsigned WordW = 32;
  localparam int unsigned StatusLsb = WordW / 2;
  // after the header, the trigger block and the flag block
  localparam logic [FRAG_LEN_W-1:0] CandBeat = FRAG_LEN_W'(1 + 4 + 2);
  localparam logic [FRAG_LEN_W-1:0] FirstBlockBeat = CandBeat + FRAG_LEN_W'(CAND_BLOCK_BEATS);
  localparam logic [FRAG_VERSION_W-1:0] VersionTiming = 4'd2;
  localparam int unsigned MetStatusBit = 13;

  typedef logic [BEAT_W/WordW-1:0][WordW-1:0] words_t;

  function automatic logic [31:0] crc32_step(logic [31:0] crc, logic [BEAT_W-1:0] data);
    for (int index = 0; index < BEAT_W; index++) begin
      crc = {1'b0, crc[31:1]} ^ ({32{crc[0] ^ data[index]}} & 32'hEDB88320);
    end
    return crc;
  endfunction

  // the first edge can come at time zero, before the inputs are driven
  bit started_q;
  always_ff @(posedge clk) started_q <= 1'b1;

  words_t words;
  logic resync;
  logic new_beat;
  logic frag_start;
  logic trailer_new;
  logic in_transmission;
  logic truncated;
  gt_event_type_e header_type;

  logic held_q;
  logic open_q;
  logic truncate_due_q;
  logic [31:0] crc_q;
  logic [FRAG_LEN_W-1:0] count_q;
  logic [FRAG_LEN_W-1:0] header_length_q;
  gt_event_type_e header_type_q;
  logic [NUM_BUILDERS-1:0] block_header_due_q;
  logic [NUM_BUILDERS-1:0][7:0] block_len_q;
  logic [CAND_COUNT_W-1:0] cand_count_q;
  gt_cal_mark_t cal_q;
  gt_candidate_t [MAX_CANDIDATES-1:0] cand_q;
  gt_met_sums_t met_q;
  logic cand_bad_q;
  words_t cand_head;
  logic body_beat;

  assign words = m_axis_tdata;
  assign resync = tcd_timing.resync;
  assign new_beat = m_axis_tvalid && !held_q;
  assign frag_start = new_beat && !open_q;
  assign trailer_new = new_beat && m_axis_tlast;
  assign in_transmission = (open_q || frag_start) && !(m_axis_tvalid && m_axis_tlast);
  assign truncated = words[2][0];
  assign header_type = gt_event_type_e'(words[1][31:29]);
  assign body_beat = new_beat && !frag_start && !m_axis_tlast && header_type_q == EVENT_NORMAL;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q          <= 1'b0;
      open_q          <= 1'b0;
      truncate_due_q  <= 1'b0;
      crc_q           <= '1;
      count_q         <= '0;
      header_length_q <= '0;
      header_type_q   <= EVENT_NORMAL;
    end else begin
      held_q <= m_axis_tvalid && !m_axis_tready;
      if (new_beat) begin
        open_q  <= !m_axis_tlast;
        count_q <= frag_start ? FRAG_LEN_W'(1) : count_q + 1'b1;
        crc_q   <= crc32_step(frag_start ? '1 : crc_q, m_axis_tdata);
      end
      if (frag_start) begin
        header_length_q <= words[3][FRAG_LEN_W-1:0];
        header_type_q   <= header_type;
      end
      if (resync && in_transmission) begin
        truncate_due_q <= 1'b1;
      end else if (trailer_new) begin
        truncate_due_q <= 1'b0;
      end
    end
  end

  // stream rules
  control_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> !$isunknown(
      {
        m_axis_tvalid,
        m_axis_tlast,
        evb_l1b_desc_pop,
        out_build_decision_pop,
        out_build_len_pop,
        out_build_beat_ready
      }
  ));

  data_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> !$isunknown(m_axis_tdata))
  else $error("event output beat unknown");

  keep_full_a :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> m_axis_tkeep == '1);

  stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && m_axis_tvalid && !m_axis_tready |=>
      m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tkeep
  ))
  else $error("event output beat changed or withdrawn before it was taken");

  // fragment framing
  header_marker_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      frag_start |-> words[0][31:24] == FRAG_HEADER_MARKER && !m_axis_tlast)
  else $error("fragment does not start with a header beat");

  short_length_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      frag_start && header_type != EVENT_NORMAL |-> words[3][FRAG_LEN_W-1:0] == FRAG_LEN_W'(2))
  else $error("two-beat fragment with length %0d", $sampled(words[3][FRAG_LEN_W-1:0]));

  header_version_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      frag_start |-> words[1][24:12] == '0 && words[3][31:30] == '0)
  else
    $error(
        "header word 1 %08x or status %04x malformed", $sampled(words[1]), $sampled(words[3][31:16])
    );

  // A normal fragment's decision stays at the head of the queue until its
  // trailer, so its timing bit is still there when the header is presented.
  version_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      frag_start |-> words[1][28:25] == ((header_type == EVENT_NORMAL && build_out_timing) ?
      VersionTiming : FRAG_VERSION))
  else $error("%0d header of version %0d", header_type, $sampled(words[1][28:25]));

  // candidate status from the record, none in lost and flushed fragments
  short_cand_status_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      frag_start && (header_type == EVENT_LOST || header_type == EVENT_FLUSHED)
      |-> words[3][StatusLsb+10+:2] == '0)
  else $error("candidate status in a lost or flushed fragment");

  cand_status_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      evb_l1b_desc_pop && !resync && header_type != EVENT_LOST && header_type != EVENT_FLUSHED
      |-> words[3][StatusLsb+10+:2] == {l1b_evb_desc.record.cand_bad,
                                       l1b_evb_desc.record.cand_single})
  else $error("candidate status differs from the record");

  // sums enable bit only from a record that has it, in the fragments that carry the record status
  met_status_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      evb_l1b_desc_pop && !resync |-> words[3][StatusLsb+MetStatusBit] ==
      (header_type != EVENT_LOST && header_type != EVENT_FLUSHED
      && l1b_evb_desc.record.met.enable))
  else $error("sums status bit differs from the record");

  met_status_short_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      frag_start && (header_type == EVENT_LOST || header_type == EVENT_FLUSHED)
      |-> !words[3][StatusLsb+MetStatusBit])
  else $error("sums status bit in a lost or flushed fragment");

  // calibration mark in normal and empty headers, none in the others
  cal_status_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      evb_l1b_desc_pop && !resync |-> words[3][StatusLsb+12] ==
      ((header_type == EVENT_NORMAL || header_type == EVENT_EMPTY)
      && l1b_evb_desc.cal.calibration))
  else $error("calibration status bit differs from the descriptor");

  cal_never_rejected_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      evb_l1b_desc_pop && !resync && l1b_evb_desc.cal.calibration |->
      header_type != EVENT_REJECTED)
  else $error("calibration event rejected");

  trailer_format_a :
  assert property (@(posedge clk) disable iff (!rst_n) trailer_new |->
      words[1][31:16] == {FRAG_TRAILER_MARKER, 8'h00} && words[2][31:1] == '0 && words[3] == '0)
  else $error("trailer beat malformed");

  trailer_crc_a :
  assert property (@(posedge clk) disable iff (!rst_n) trailer_new |-> words[0] == ~crc_q)
  else $error("trailer crc %08x, expected %08x", $sampled(words[0]), $sampled(~crc_q));

  trailer_length_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      trailer_new |-> words[1][FRAG_LEN_W-1:0] == count_q + 1'b1)
  else
    $error(
        "trailer length %0d, %0d beats sent",
        $sampled(
            words[1][FRAG_LEN_W-1:0]
        ),
        $sampled(
            count_q
        ) + 1
    );

  header_length_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      trailer_new && !truncated |-> words[1][FRAG_LEN_W-1:0] == header_length_q)
  else $error("complete fragment whose length differs from its header");

  // truncation on resync
  truncate_next_a :
  assert property (@(posedge clk) disable iff (!rst_n) truncate_due_q && new_beat |->
      m_axis_tlast && truncated)
  else $error("beat after a resync is not a truncating trailer");

  truncate_cause_a :
  assert property (@(posedge clk) disable iff (!rst_n) trailer_new && truncated |-> truncate_due_q)
  else $error("truncated trailer without a resync");

  // Block order of a normal fragment: the candidate block follows the
  // trigger and flag blocks and carries the record's candidates, and the
  // block of builder 0 follows it.
  always_ff @(posedge clk) begin
    if (evb_l1b_desc_pop) begin
      cand_count_q <= l1b_evb_desc.record.cand_count;
      cand_q       <= l1b_evb_desc.record.cand;
      met_q        <= l1b_evb_desc.record.met;
      cand_bad_q   <= l1b_evb_desc.record.cand_bad;
      cal_q        <= l1b_evb_desc.cal;
    end
  end

  always_comb begin
    cand_head    = '0;
    cand_head[0] = {CAND_BLOCK_MARKER, (WordW - 8)'(cand_count_q)};
    cand_head[1] = {met_q.enable, met_q.error, met_q.saturated_x, 5'b0, met_q.ex};
    cand_head[2] = {met_q.enable, met_q.error, met_q.saturated_y, 5'b0, met_q.ey};
  end

  cand_header_a :
  assert property (@(posedge clk) disable iff (!rst_n) body_beat && count_q == CandBeat |->
      m_axis_tdata == cand_head)
  else $error("candidate block opens with %032x", $sampled(m_axis_tdata));

  met_words_bad_part_a :
  assert property (@(posedge clk) disable iff (!rst_n) body_beat && count_q == CandBeat
      && cand_bad_q |-> words[1] == '0 && words[2] == '0)
  else
    $error("sum words %08x %08x from a bad candidate part", $sampled(words[1]), $sampled(words[2]));

  cand_positions_a :
  assert property (@(posedge clk) disable iff (!rst_n) body_beat
      && count_q == CandBeat + 1'b1 |-> m_axis_tdata == cand_q)
  else $error("candidate positions %032x differ from the record", $sampled(m_axis_tdata));

  // calibration word in word 3 of flag-block beat 1, zero for other events
  cal_word_a :
  assert property (@(posedge clk) disable iff (!rst_n) body_beat
      && count_q == CandBeat - 1'b1 |-> words[3] == (cal_q.calibration ?
      {5'b0, cal_q.word.step, cal_q.word.pulse, 4'b0, cal_q.word.amplitude} : '0))
  else $error("calibration word %08x", $sampled(words[3]));

  first_block_a :
  assert property (@(posedge clk) disable iff (!rst_n) body_beat && count_q == FirstBlockBeat |->
      words[0][31:24] == BLOCK_MARKER)
  else $error("beat %0d of a normal fragment is not the block of builder 0", FirstBlockBeat);

  // descriptor order, the header is presented in the cycle of its pop
  desc_pop_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) evb_l1b_desc_pop |-> l1b_evb_desc_valid);

  desc_pop_header_a :
  assert property (@(posedge clk) disable iff (!rst_n) evb_l1b_desc_pop == frag_start)
  else $error("descriptor pop not in the first cycle of a header");

  desc_event_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      evb_l1b_desc_pop |-> words[0][EVENT_W-1:0] == l1b_evb_desc.event_number)
  else
    $error(
        "fragment of event %0d for descriptor %0d",
        $sampled(
            words[0][EVENT_W-1:0]
        ),
        $sampled(
            l1b_evb_desc.event_number
        )
    );

  // a run is never unmarked, so a marked header needs a marked descriptor
  desc_renumbered_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      evb_l1b_desc_pop && words[3][WordW/2+9] |-> l1b_evb_desc.renumbered)
  else $error("renumbered header for an unmarked descriptor");

  // a resync in the pop cycle shows the same event as flushed
  desc_type_a :
  assert property (@(posedge clk) disable iff (!rst_n) evb_l1b_desc_pop && !resync |->
      (l1b_evb_desc.event_type == EVENT_NORMAL) ?
      (header_type == EVENT_NORMAL || header_type == EVENT_REJECTED) :
      (header_type == l1b_evb_desc.event_type))
  else $error("fragment type differs from its descriptor");

  // decisions, popped with a rejected header or a complete normal trailer
  decision_pop_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_build_decision_pop |-> build_out_decision_valid);

  decision_pop_when_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_build_decision_pop |->
      (frag_start && header_type == EVENT_REJECTED)
      || (trailer_new && !truncated && header_type_q == EVENT_NORMAL))
  else $error("decision popped outside its fragment");

  decision_pop_due_a :
  assert property (@(posedge clk) disable iff (!rst_n) !resync &&
      ((frag_start && header_type == EVENT_REJECTED)
      || (trailer_new && !truncated && header_type_q == EVENT_NORMAL))
      |-> out_build_decision_pop)
  else $error("decision not popped");

  // A waiting descriptor is popped within three cycles after the end of the
  // fragment in transmission, while the output, the decision and the blocks
  // are ready. The formal proof of the output handler gives this bound.
  logic pop_ready;
  logic [FRAG_LEN_W-1:0] pop_wait_q;
  logic [FRAG_LEN_W-1:0] frag_len_q;

  assign pop_ready = m_axis_tready && build_out_decision_valid && (&build_out_len_valid)
      && (&build_out_beat_valid) && !resync;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_wait_q <= '0;
      frag_len_q <= FRAG_LEN_W'(2);
    end else begin
      pop_wait_q <= (l1b_evb_desc_valid && !evb_l1b_desc_pop && pop_ready) ? pop_wait_q + 1'b1 : '0;
      if (frag_start) begin
        frag_len_q <= words[3][FRAG_LEN_W-1:0];
      end
    end
  end

  pop_progress_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(pop_wait_q) < 32'(frag_len_q) + 3)
  else $error("descriptor waits %0d cycles with the output ready", pop_wait_q);

  // block streams, one builder at a time, each block opening with its header word
  len_pop_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_build_len_pop & ~build_out_len_valid) == '0);

  one_builder_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      out_build_beat_ready
  ) && $onehot0(
      out_build_len_pop
  ));

  for (genvar builder = 0; builder < NUM_BUILDERS; builder++) begin : g_builder
    logic take;
    logic header_due;
    logic [7:0] expected_len;

    assign take = out_build_beat_ready[builder] && build_out_beat_valid[builder];
    assign header_due = out_build_len_pop[builder] || block_header_due_q[builder];
    assign expected_len = out_build_len_pop[builder] ? build_out_len[builder] :
        block_len_q[builder];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        block_header_due_q[builder] <= 1'b0;
        block_len_q[builder]        <= '0;
      end else begin
        if (resync || take || out_build_len_pop[builder]) begin
          block_header_due_q[builder] <= !resync && !take && out_build_len_pop[builder];
        end
        if (out_build_len_pop[builder]) begin
          block_len_q[builder] <= build_out_len[builder];
        end
      end
    end

    len_nonzero_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_build_len_pop[builder] |-> build_out_len[builder] != '0)
    else $error("builder %0d published an empty block", builder);

    block_header_a :
    assert property (@(posedge clk) disable iff (!rst_n) take && header_due |->
        build_out_beat[builder][31:16] == {BLOCK_MARKER + 8'(builder), expected_len})
    else
      $error(
          "builder %0d block opens with %08x, length %0d",
          builder,
          $sampled(
              build_out_beat[builder][31:0]
          ),
          $sampled(
              expected_len
          )
      );

  end

endmodule

bind gt_evb_out gt_evb_out_chk u_gt_evb_out_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .tcd_timing              (tcd_timing),
    .l1b_evb_desc            (l1b_evb_desc),
    .l1b_evb_desc_valid      (l1b_evb_desc_valid),
    .evb_l1b_desc_pop        (evb_l1b_desc_pop),
    .build_out_decision_valid(build_out_decision_valid),
    .build_out_timing        (build_out_timing),
    .out_build_decision_pop  (out_build_decision_pop),
    .build_out_len_valid     (build_out_len_valid),
    .build_out_len           (build_out_len),
    .out_build_len_pop       (out_build_len_pop),
    .build_out_beat_valid    (build_out_beat_valid),
    .build_out_beat          (build_out_beat),
    .out_build_beat_ready    (out_build_beat_ready),
    .m_axis_tdata            (m_axis_tdata),
    .m_axis_tkeep            (m_axis_tkeep),
    .m_axis_tlast            (m_axis_tlast),
    .m_axis_tvalid           (m_axis_tvalid),
    .m_axis_tready           (m_axis_tready)
);
