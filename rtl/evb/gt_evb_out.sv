module gt_evb_out
  import gt_pkg::*;
  import gt_evb_out_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  gt_timing_t                                   tcd_timing,
    // fragment descriptors in output order
    input  gt_frag_desc_t                                l1b_evb_desc,
    input  logic                                         l1b_evb_desc_valid,
    output logic                                         evb_l1b_desc_pop,
    // decisions of normal events, in event order
    input  gt_decision_t                                 build_out_decision,
    input  logic                                         build_out_decision_valid,
    // channel timing of the event at the head of the decisions
    input  logic                                         build_out_timing,
    output logic                                         out_build_decision_pop,
    // published block lengths in beats, one per accepted event and builder
    input  logic          [NUM_BUILDERS-1:0]             build_out_len_valid,
    input  logic          [NUM_BUILDERS-1:0][       7:0] build_out_len,
    output logic          [NUM_BUILDERS-1:0]             out_build_len_pop,
    // published block beats
    input  logic          [NUM_BUILDERS-1:0]             build_out_beat_valid,
    input  logic          [NUM_BUILDERS-1:0][BEAT_W-1:0] build_out_beat,
    output logic          [NUM_BUILDERS-1:0]             out_build_beat_ready,
    // event output
    output logic          [      BEAT_W-1:0]             m_axis_tdata,
    output logic          [  BEAT_BYTES-1:0]             m_axis_tkeep,
    output logic                                         m_axis_tlast,
    output logic                                         m_axis_tvalid,
    input  logic                                         m_axis_tready
);

  localparam logic [BUILDER_W-1:0] LastBuilder = BUILDER_W'(NUM_BUILDERS - 1);
  localparam logic [SECTION_INDEX_W-1:0] LastTriggerBeat = SECTION_INDEX_W'(TRIGGER_BEATS - 1);
  localparam logic [SECTION_INDEX_W-1:0] LastFlagBeat = SECTION_INDEX_W'(FLAG_BEATS - 1);
  localparam logic [SECTION_INDEX_W-1:0] LastCandBeat = SECTION_INDEX_W'(CAND_BEATS - 1);
  localparam int unsigned SumW = FRAG_LEN_W;
  localparam int unsigned CalPulseLsb = 16;
  localparam int unsigned CalStepLsb = CalPulseLsb + CAL_PULSE_W;

  typedef logic [BEAT_WORDS-1:0][WORD_W-1:0] words_t;

  // sequencer state
  gt_evb_out_seq_e state_q;
  gt_evb_out_seq_e state_next;
  logic state_enable;
  logic short_q;
  logic short_next;
  logic reject_q;
  logic reject_next;
  logic [SECTION_INDEX_W-1:0] section_beat_q;
  logic [SECTION_INDEX_W-1:0] section_beat_next;
  logic [BUILDER_W-1:0] builder_q;
  logic [BUILDER_W-1:0] builder_next;
  logic [BLOCK_LEN_W-1:0] remaining_q;
  logic [BLOCK_LEN_W-1:0] remaining_next;
  logic block_first_q;
  logic block_first_next;
  logic header_wait_q;
  logic decision_wait_q;

  // fragment contents
  gt_frag_desc_t desc_q;
  logic [FILTER_SUM_W-1:0] energy_q;
  logic [WORD_W-1:0] counts_q;
  logic [NUM_BUILDERS-1:0][BLOCK_LEN_W-1:0] block_len_q;
  logic [BEAT_W-1:0] header_q;
  gt_frag_header_t header_next;

  logic resync;
  logic desc_take;
  logic desc_short;
  gt_frag_desc_t desc_now;
  logic decide_ready;
  logic decide_reject;
  logic decide_accept;
  logic header_load;
  logic header_direct;
  gt_evb_out_seq_e after_header;
  logic [SumW-1:0] normal_length;
  gt_frag_status_t record_status;
  gt_frag_status_t decision_status;

  logic block_beat_ready;
  logic block_take;
  logic block_advance;
  logic [BUILDER_W-1:0] builder_following;

  words_t trigger_beat;
  words_t flag_beat;
  words_t cand_beat;
  logic [WORD_W-1:0] met_x_word;
  logic [WORD_W-1:0] met_y_word;
  logic [WORD_W-1:0] cal_word;

  logic seq_stream_valid;
  gt_evb_out_beat_t seq_stream_beat;
  logic stream_seq_ready;
  logic stream_desc_pop;
  logic stream_decision_pop;
  logic push;
  logic header_push;
  logic decision_push;

  logic unused_inputs;

  assign unused_inputs = ^{
    tcd_timing.running,
    tcd_timing.xing_start,
    tcd_timing.phase,
    tcd_timing.bunch,
    tcd_timing.orbit,
    tcd_timing.xing,
    tcd_timing.bc0,
    tcd_timing.l1a,
    tcd_timing.ecr,
    desc_now.slot
  };

  assign resync = tcd_timing.resync;

  // descriptor and decision intake, a decision ready at once taken with the descriptor
  assign desc_take = (state_q == SEQ_IDLE) && l1b_evb_desc_valid && !header_wait_q && !resync;
  assign desc_short = l1b_evb_desc.event_type != EVENT_NORMAL;
  assign desc_now = desc_take ? l1b_evb_desc : desc_q;

  assign decide_ready = ((state_q == SEQ_DECIDE) || (desc_take && !desc_short))
      && !decision_wait_q && build_out_decision_valid && !resync;
  assign decide_reject = decide_ready && build_out_decision.reject;
  assign decide_accept = decide_ready && !build_out_decision.reject && (&build_out_len_valid);
  assign header_load = (desc_take && desc_short) || decide_reject || decide_accept;

  // A header goes to the stream in the cycle it is formed when the stream
  // takes a beat, so two-beat fragments follow one another without a gap.
  assign header_direct = header_load && stream_seq_ready;
  assign after_header = ((desc_take && desc_short) || decide_reject) ? SEQ_TRAILER : SEQ_TRIGGER;

  always_comb begin
    normal_length = SumW'(FIXED_BEATS);
    for (int builder = 0; builder < NUM_BUILDERS; builder++) begin
      normal_length = normal_length + SumW'(build_out_len[builder]);
    end
  end

  // header status
  always_comb begin
    record_status                 = '0;
    decision_status               = '0;
    record_status.prim_single     = desc_now.record.prim_single;
    record_status.prim_bad        = desc_now.record.prim_bad;
    record_status.flag_single     = desc_now.record.flag_single;
    record_status.flag_bad        = desc_now.record.flag_bad;
    record_status.cand_single     = desc_now.record.cand_single;
    record_status.cand_bad        = desc_now.record.cand_bad;
    record_status.renumbered      = desc_now.renumbered;
    record_status.calibration     = desc_now.cal.calibration;
    record_status.met_enable      = desc_now.record.met.enable;
    decision_status.filter_enable = build_out_decision.filter_enable;
    decision_status.above_min     = build_out_decision.above_min;
    decision_status.above_max     = build_out_decision.above_max;
    decision_status.in_window     = build_out_decision.in_window;
    decision_status.incomplete    = build_out_decision.incomplete;
  end

  // header fields by fragment type
  always_comb begin
    header_next              = '0;
    header_next.marker       = FRAG_HEADER_MARKER;
    header_next.version      = FRAG_VERSION;
    header_next.event_number = desc_now.event_number;
    header_next.bunch        = desc_now.bunch;
    header_next.orbit        = desc_now.orbit;
    header_next.status       = record_status | decision_status;
    header_next.length       = SHORT_FRAG_BEATS;
    if (desc_take && desc_short) begin
      header_next.event_type = desc_now.event_type;
      if (desc_now.event_type == EVENT_EMPTY) begin
        header_next.status = record_status;
      end else begin
        header_next.bunch             = '0;
        header_next.orbit             = '0;
        header_next.status            = '0;
        header_next.status.renumbered = desc_now.renumbered;
      end
    end else if (decide_reject) begin
      header_next.event_type = EVENT_REJECTED;
    end else begin
      header_next.event_type = EVENT_NORMAL;
      header_next.length     = normal_length;
      if (build_out_timing) begin
        header_next.version = FRAG_VERSION_TIMING;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (desc_take) begin
      desc_q <= l1b_evb_desc;
    end
  end

  always_ff @(posedge clk) begin
    if (header_load) begin
      header_q <= header_next;
    end
  end

  always_ff @(posedge clk) begin
    if (decide_accept) begin
      energy_q    <= build_out_decision.energy;
      counts_q    <= {build_out_decision.forced_count, build_out_decision.other_count};
      block_len_q <= build_out_len;
    end
  end

  // Calibration word of flag-block beat 1. The latency buffer zeroes the mark
  // of every other event, so it needs no select here.
  always_comb begin
    cal_word = '0;
    cal_word[CalStepLsb+:CAL_STEP_W] = desc_q.cal.word.step;
    cal_word[CalPulseLsb+:CAL_PULSE_W] = desc_q.cal.word.pulse;
    cal_word[CAL_AMP_W-1:0] = desc_q.cal.word.amplitude;
  end

  // trigger, flag and candidate blocks
  always_comb begin
    trigger_beat = '0;
    case (section_beat_q)
      2'd0: trigger_beat = desc_q.record.cet[NUM_TOWERS/2-1:0];
      2'd1: trigger_beat = desc_q.record.cet[NUM_TOWERS-1:NUM_TOWERS/2];
      2'd2: begin
        trigger_beat[0] = desc_q.record.fine_grain;
        trigger_beat[1] = desc_q.record.tower_error;
        trigger_beat[2] = {
          desc_q.record.in_window,
          desc_q.record.above_max,
          desc_q.record.above_min,
          16'b0,
          desc_q.record.bc0_tag,
          desc_q.record.bunch
        };
        trigger_beat[3] = WORD_W'(desc_q.record.total);
      end
      default: begin
        for (int quadrant = 0; quadrant < NUM_QUADRANTS; quadrant++) begin
          trigger_beat[quadrant] = WORD_W'(desc_q.record.quadrant[quadrant]);
        end
      end
    endcase
  end

  always_comb begin
    flag_beat = '0;
    if (section_beat_q == '0) begin
      flag_beat = {desc_q.record.class_code, desc_q.record.flag};
    end else begin
      flag_beat[0] = WORD_W'(energy_q);
      flag_beat[1] = counts_q;
      flag_beat[2] = WORD_W'(desc_q.record.halo_missing);
      flag_beat[3] = cal_word;
    end
  end

  // sum words as read, zero for a bad candidate part
  assign met_x_word = {
    desc_q.record.met.enable,
    desc_q.record.met.error,
    desc_q.record.met.saturated_x,
    MET_WORD_ZERO_W'(0),
    desc_q.record.met.ex
  };
  assign met_y_word = {
    desc_q.record.met.enable,
    desc_q.record.met.error,
    desc_q.record.met.saturated_y,
    MET_WORD_ZERO_W'(0),
    desc_q.record.met.ey
  };

  always_comb begin
    cand_beat = '0;
    if (section_beat_q == '0) begin
      cand_beat[0] = {CAND_BLOCK_MARKER, (WORD_W - 8)'(desc_q.record.cand_count)};
      cand_beat[1] = met_x_word;
      cand_beat[2] = met_y_word;
    end else begin
      cand_beat = desc_q.record.cand;
    end
  end

  // data blocks
  assign block_beat_ready = (state_q == SEQ_BLOCK) && (remaining_q != '0) && stream_seq_ready;
  assign block_take = block_beat_ready && build_out_beat_valid[builder_q];
  assign block_advance = (state_q == SEQ_BLOCK) && !resync
      && ((remaining_q == '0) || (block_take && (remaining_q == BLOCK_LEN_W'(1))));
  assign builder_following = builder_q + 1'b1;

  always_comb begin
    out_build_beat_ready = '0;
    out_build_len_pop    = '0;
    out_build_beat_ready[builder_q] = block_beat_ready;
    out_build_len_pop[builder_q] = (state_q == SEQ_BLOCK) && block_first_q && !resync;
  end

  // beat to the stream
  always_comb begin
    seq_stream_valid = 1'b0;
    seq_stream_beat = '0;
    seq_stream_beat.kind = BEAT_BODY;
    case (state_q)
      SEQ_IDLE, SEQ_DECIDE: begin
        seq_stream_valid = header_direct;
        seq_stream_beat.kind = BEAT_HEADER;
        seq_stream_beat.decision_pop = decide_reject;
        seq_stream_beat.data = header_next;
      end
      SEQ_HEADER: begin
        seq_stream_valid = stream_seq_ready;
        seq_stream_beat.kind = BEAT_HEADER;
        seq_stream_beat.decision_pop = reject_q;
        seq_stream_beat.data = header_q;
      end
      SEQ_TRIGGER: begin
        seq_stream_valid = stream_seq_ready;
        seq_stream_beat.data = trigger_beat;
      end
      SEQ_FLAG: begin
        seq_stream_valid = stream_seq_ready;
        seq_stream_beat.data = flag_beat;
      end
      SEQ_CAND: begin
        seq_stream_valid = stream_seq_ready;
        seq_stream_beat.data = cand_beat;
      end
      SEQ_BLOCK: begin
        seq_stream_valid = block_take;
        seq_stream_beat.data = build_out_beat[builder_q];
      end
      SEQ_TRAILER: begin
        seq_stream_valid = stream_seq_ready;
        seq_stream_beat.kind = BEAT_TRAILER;
        seq_stream_beat.decision_pop = !short_q;
      end
      default: ;
    endcase
  end

  assign push = seq_stream_valid;

  // sequencer
  always_comb begin
    state_next        = state_q;
    short_next        = short_q;
    reject_next       = reject_q;
    section_beat_next = section_beat_q;
    builder_next      = builder_q;
    remaining_next    = remaining_q;
    block_first_next  = 1'b0;
    state_enable      = 1'b0;
    if (resync) begin
      state_next   = SEQ_IDLE;
      state_enable = 1'b1;
    end else begin
      case (state_q)
        SEQ_IDLE: begin
          state_enable      = desc_take;
          state_next        = SEQ_DECIDE;
          short_next        = desc_short || decide_reject;
          reject_next       = decide_reject;
          section_beat_next = '0;
          if (header_direct) begin
            state_next = after_header;
          end else if (header_load) begin
            state_next = SEQ_HEADER;
          end
        end
        SEQ_DECIDE: begin
          state_enable      = header_load;
          state_next        = header_direct ? after_header : SEQ_HEADER;
          short_next        = decide_reject;
          reject_next       = decide_reject;
          section_beat_next = '0;
        end
        SEQ_HEADER: begin
          state_enable      = push;
          state_next        = short_q ? SEQ_TRAILER : SEQ_TRIGGER;
          section_beat_next = '0;
        end
        SEQ_TRIGGER: begin
          state_enable      = push;
          state_next        = (section_beat_q == LastTriggerBeat) ? SEQ_FLAG : SEQ_TRIGGER;
          section_beat_next = (section_beat_q == LastTriggerBeat) ? '0 : section_beat_q + 1'b1;
        end
        SEQ_FLAG: begin
          state_enable      = push;
          state_next        = (section_beat_q == LastFlagBeat) ? SEQ_CAND : SEQ_FLAG;
          section_beat_next = (section_beat_q == LastFlagBeat) ? '0 : section_beat_q + 1'b1;
        end
        SEQ_CAND: begin
          state_enable      = push;
          state_next        = (section_beat_q == LastCandBeat) ? SEQ_BLOCK : SEQ_CAND;
          section_beat_next = section_beat_q + 1'b1;
          builder_next      = '0;
          remaining_next    = block_len_q[0];
          block_first_next  = push && (section_beat_q == LastCandBeat);
        end
        SEQ_BLOCK: begin
          state_enable     = block_take || block_advance || block_first_q;
          state_next       = (block_advance && builder_q == LastBuilder) ? SEQ_TRAILER : SEQ_BLOCK;
          remaining_next   = remaining_q - BLOCK_LEN_W'(block_take);
          block_first_next = block_advance && (builder_q != LastBuilder);
          if (block_advance) begin
            builder_next   = builder_following;
            remaining_next = block_len_q[builder_following];
          end
        end
        SEQ_TRAILER: begin
          state_enable = push;
          state_next   = SEQ_IDLE;
        end
        default: begin
          state_enable = 1'b1;
          state_next   = SEQ_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= SEQ_IDLE;
      short_q        <= 1'b0;
      reject_q       <= 1'b0;
      section_beat_q <= '0;
      builder_q      <= '0;
      remaining_q    <= '0;
      block_first_q  <= 1'b0;
    end else if (state_enable) begin
      state_q        <= state_next;
      short_q        <= short_next;
      reject_q       <= reject_next;
      section_beat_q <= section_beat_next;
      builder_q      <= builder_next;
      remaining_q    <= remaining_next;
      block_first_q  <= block_first_next;
    end
  end

  // pops not yet seen at the head of the descriptor and decision queues
  assign header_push   = push && (seq_stream_beat.kind == BEAT_HEADER);
  assign decision_push = push && seq_stream_beat.decision_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_wait_q   <= 1'b0;
      decision_wait_q <= 1'b0;
    end else begin
      header_wait_q   <= !resync && (header_push || (header_wait_q && !stream_desc_pop));
      decision_wait_q <= !resync && (decision_push || (decision_wait_q && !stream_decision_pop));
    end
  end

  gt_evb_out_stream u_stream (
      .clk                (clk),
      .rst_n              (rst_n),
      .tcd_resync         (resync),
      .seq_stream_valid   (seq_stream_valid),
      .seq_stream_beat    (seq_stream_beat),
      .stream_seq_ready   (stream_seq_ready),
      .stream_desc_pop    (stream_desc_pop),
      .stream_decision_pop(stream_decision_pop),
      .m_axis_tdata       (m_axis_tdata),
      .m_axis_tkeep       (m_axis_tkeep),
      .m_axis_tlast       (m_axis_tlast),
      .m_axis_tvalid      (m_axis_tvalid),
      .m_axis_tready      (m_axis_tready)
  );

  assign evb_l1b_desc_pop = stream_desc_pop;
  assign out_build_decision_pop = stream_decision_pop;

endmodule
