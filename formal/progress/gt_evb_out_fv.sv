module gt_evb_out_fv
  import gt_pkg::*;
  import gt_evb_out_pkg::*;
#(
    // consecutive ready cycles within which a waiting descriptor is popped
    parameter int unsigned POP_BOUND = 24,
    // largest block in beats, kept small so that a fragment ends within the bound
    parameter int unsigned BLOCK_MAX = 3,
    // 0 pop with its own header, 1 pop bound, 2 pop within the fragment length, 3 cover
    parameter int unsigned CHECK = 0
) (
    input logic                                         clk,
    input logic                                         resync,
    input gt_frag_desc_t                                desc,
    input logic                                         desc_valid,
    input gt_decision_t                                 decision,
    input logic                                         decision_valid,
    input logic                                         decision_timing,
    input logic          [NUM_BUILDERS-1:0]             len_valid,
    input logic          [NUM_BUILDERS-1:0][       7:0] len,
    input logic          [NUM_BUILDERS-1:0]             beat_valid,
    input logic          [NUM_BUILDERS-1:0][BEAT_W-1:0] beat,
    input logic                                         tready
);

  localparam int unsigned WaitW = 8;
  localparam bit CheckPop = CHECK == 0 || CHECK == 3;
  localparam bit CheckBound = CHECK == 1 || CHECK == 3;
  localparam bit CheckLength = CHECK == 2 || CHECK == 3;

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;
  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  gt_timing_t timing;
  always_comb begin
    timing        = '0;
    timing.resync = resync;
  end

  logic                    desc_pop;
  logic                    decision_pop;
  logic [NUM_BUILDERS-1:0] len_pop;
  logic [NUM_BUILDERS-1:0] beat_ready;
  logic [      BEAT_W-1:0] tdata;
  logic [  BEAT_BYTES-1:0] tkeep;
  logic                    tlast;
  logic                    tvalid;

  gt_evb_out u_out (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .tcd_timing              (timing),
      .l1b_evb_desc            (desc),
      .l1b_evb_desc_valid      (desc_valid),
      .evb_l1b_desc_pop        (desc_pop),
      .build_out_decision      (decision),
      .build_out_decision_valid(decision_valid),
      .build_out_timing        (decision_timing),
      .out_build_decision_pop  (decision_pop),
      .build_out_len_valid     (len_valid),
      .build_out_len           (len),
      .out_build_len_pop       (len_pop),
      .build_out_beat_valid    (beat_valid),
      .build_out_beat          (beat),
      .out_build_beat_ready    (beat_ready),
      .m_axis_tdata            (tdata),
      .m_axis_tkeep            (tkeep),
      .m_axis_tlast            (tlast),
      .m_axis_tvalid           (tvalid),
      .m_axis_tready           (tready)
  );

  // Contracts of the latency buffer and the builders: a descriptor, a
  // decision and a length stay until they are taken. Only the fields that
  // steer the handler are held, the others stay free.
  gt_event_type_e desc_type_q;
  logic [EVENT_W-1:0] desc_number_q;
  logic decision_reject_q;
  logic desc_held_q;
  logic decision_held_q;
  logic [NUM_BUILDERS-1:0] len_held_q;
  logic [NUM_BUILDERS-1:0][7:0] len_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_held_q     <= 1'b0;
      decision_held_q <= 1'b0;
      len_held_q      <= '0;
    end else begin
      desc_held_q     <= desc_valid && !desc_pop && !resync;
      decision_held_q <= decision_valid && !decision_pop && !resync;
      len_held_q      <= len_valid & ~len_pop & {NUM_BUILDERS{!resync}};
    end
    desc_type_q       <= desc.event_type;
    desc_number_q     <= desc.event_number;
    decision_reject_q <= decision.reject;
    len_q             <= len;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assume (!desc_held_q || (desc_valid && desc.event_type == desc_type_q
                               && desc.event_number == desc_number_q));
      assume (!decision_held_q || (decision_valid && decision.reject == decision_reject_q));
      for (int builder = 0; builder < NUM_BUILDERS; builder++) begin
        assume (!len_held_q[builder] || (len_valid[builder] && len[builder] == len_q[builder]));
        assume (!len_valid[builder] || (len[builder] != '0 && len[builder] <= 8'(BLOCK_MAX)));
      end
    end
  end

  // a waiting descriptor while the output, the decisions and the blocks are ready
  logic ready;
  logic [WaitW-1:0] wait_q;

  assign ready = tready && decision_valid && (&len_valid) && (&beat_valid) && !resync;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      wait_q <= (desc_valid && !desc_pop && ready) ? wait_q + 1'b1 : '0;
    end
  end

  // fragments as the stream shows them
  logic held_q;
  logic open_q;
  logic frag_start;
  gt_frag_header_t stream_header;

  assign frag_start = tvalid && !held_q && !open_q;
  assign stream_header = tdata;

  logic [FRAG_LEN_W-1:0] frag_len_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q     <= 1'b0;
      open_q     <= 1'b0;
      frag_len_q <= FRAG_LEN_W'(2);
    end else begin
      if (frag_start) begin
        frag_len_q <= stream_header.length;
      end
      held_q <= tvalid && !tready;
      if (tvalid && !held_q) begin
        open_q <= !tlast;
      end
    end
  end

  // Lemmas of the length bound. In every ready cycle the handler loads one
  // beat of the fragment in transmission or comes one cycle nearer to
  // loading the waiting header, so the wait plus the ready cycles still
  // needed stays within the length of that fragment.
  if (CHECK == 2) begin : g_length_lemmas
    gt_evb_out_seq_e state;
    logic [SECTION_INDEX_W-1:0] section;
    logic short_frag;
    logic skid;
    logic skid_header;
    logic skid_decision;
    logic present;
    logic fresh;
    gt_evb_out_beat_e present_kind;
    logic frag_open;
    logic truncate;
    logic header_sent;
    logic decision_sent;
    logic body;
    logic in_transmission;
    logic lengths_legal;
    logic [31:0] blocks_total;
    logic [31:0] blocks_after;
    logic [31:0] frag_beats;
    logic [31:0] seq_left;
    logic [31:0] decide_cost;
    logic [31:0] cost;
    gt_frag_header_t header_formed;
    gt_frag_header_t header_skid;
    gt_frag_header_t header_present;

    always_comb begin
      state           = u_out.state_q;
      section         = u_out.section_beat_q;
      short_frag      = u_out.short_q;
      skid            = u_out.u_stream.skid_valid_q;
      skid_header     = skid && u_out.u_stream.skid_q.kind == BEAT_HEADER;
      skid_decision   = skid && u_out.u_stream.skid_q.decision_pop;
      present         = u_out.u_stream.present_valid_q;
      fresh           = u_out.u_stream.present_fresh_q;
      present_kind    = u_out.u_stream.present_q.kind;
      frag_open       = u_out.u_stream.frag_open_q;
      truncate        = u_out.u_stream.truncate_q;
      header_sent     = u_out.u_stream.desc_pop_q;
      decision_sent   = u_out.u_stream.decision_pop_q;
      body            = state inside {SEQ_TRIGGER, SEQ_FLAG, SEQ_CAND, SEQ_BLOCK, SEQ_TRAILER};
      in_transmission = body && !skid_header && !header_sent;
      header_formed   = u_out.header_q;
      header_skid     = u_out.u_stream.skid_q.data;
      header_present  = u_out.u_stream.present_q.data;

      // length of the sequencer's fragment
      blocks_total    = '0;
      blocks_after    = '0;
      lengths_legal   = 1'b1;
      for (int builder = 0; builder < NUM_BUILDERS; builder++) begin
        blocks_total = blocks_total + 32'(u_out.block_len_q[builder]);
        if (builder > int'(u_out.builder_q)) begin
          blocks_after = blocks_after + 32'(u_out.block_len_q[builder]);
        end
        if (u_out.block_len_q[builder] == '0 || u_out.block_len_q[builder] > 8'(BLOCK_MAX)) begin
          lengths_legal = 1'b0;
        end
      end
      frag_beats = short_frag ? 32'(SHORT_FRAG_BEATS) : 32'(FIXED_BEATS) + blocks_total;

      // beats the sequencer still pushes
      case (state)
        SEQ_TRIGGER: seq_left = frag_beats - 1 - 32'(section);
        SEQ_FLAG:    seq_left = frag_beats - 1 - TRIGGER_BEATS - 32'(section);
        SEQ_CAND:    seq_left = frag_beats - 1 - TRIGGER_BEATS - FLAG_BEATS - 32'(section);
        SEQ_BLOCK:   seq_left = 32'(u_out.remaining_q) + blocks_after + 1;
        SEQ_TRAILER: seq_left = 1;
        default:     seq_left = '0;
      endcase

      // ready cycles before a decision's header is loaded
      if (skid_decision) begin
        decide_cost = 2;
      end else if (decision_sent || skid || truncate) begin
        decide_cost = 1;
      end else begin
        decide_cost = '0;
      end

      // ready cycles before the waiting header is loaded
      case (state)
        SEQ_IDLE: begin
          cost = (desc.event_type == EVENT_NORMAL) ? decide_cost : 32'(skid || truncate);
        end
        SEQ_DECIDE: cost = decide_cost;
        SEQ_HEADER: cost = 32'(skid) + 32'(truncate);
        default:    cost = skid_header ? '0 : 32'(skid) + seq_left + 1;
      endcase
    end

    always @(posedge clk) begin
      if (rst_n) begin
        // presented beat and fragments on the stream
        assert (!fresh || present);
        assert (held_q == (present && !fresh));
        assert (header_sent == (fresh && present_kind == BEAT_HEADER));
        assert (!fresh || open_q == (present_kind != BEAT_HEADER));
        assert (fresh || open_q == frag_open);
        assert (!present || frag_open == (present_kind != BEAT_TRAILER));
        assert (!present || present_kind inside {BEAT_HEADER, BEAT_BODY, BEAT_TRAILER});
        assert (frag_len_q >= FRAG_LEN_W'(SHORT_FRAG_BEATS));

        // skid entry
        assert (!skid || frag_open == !skid_header);
        assert (!skid || u_out.u_stream.skid_q.kind inside {BEAT_HEADER, BEAT_BODY, BEAT_TRAILER});
        assert (!body || frag_open == !skid_header);
        assert (!body || !skid || skid_header
                || (u_out.u_stream.skid_q.kind == BEAT_BODY && !skid_decision));
        assert (body || frag_open == (skid || truncate));
        assert (body || !skid || u_out.u_stream.skid_q.kind == BEAT_TRAILER);

        // pops not yet seen by the sequencer
        assert (u_out.header_wait_q == (skid_header || header_sent));
        assert (u_out.decision_wait_q == (skid_decision || decision_sent));
        assert (!decision_sent || !skid_decision);
        assert (!truncate || (!skid && !decision_sent && !header_sent
                              && state inside {SEQ_IDLE, SEQ_DECIDE, SEQ_HEADER}));

        // fragment in the sequencer
        assert (!(state inside {SEQ_TRIGGER, SEQ_FLAG, SEQ_CAND, SEQ_BLOCK}) || !short_frag);
        assert (state != SEQ_FLAG || section < SECTION_INDEX_W'(FLAG_BEATS));
        assert (state != SEQ_CAND || section < SECTION_INDEX_W'(CAND_BEATS));
        assert (state != SEQ_BLOCK || (u_out.remaining_q != '0
                                       && u_out.remaining_q <= u_out.block_len_q[u_out.builder_q]));
        assert (short_frag || !(body || state == SEQ_HEADER) || lengths_legal);
        assert (state != SEQ_DECIDE || (desc_held_q && desc_type_q == EVENT_NORMAL));

        // header length on its way to the stream
        assert (state != SEQ_HEADER || header_formed.length == FRAG_LEN_W'(frag_beats));
        assert (!skid_header || ((state == SEQ_TRIGGER && section == '0 && !short_frag)
                                 || (state == SEQ_TRAILER && short_frag)));
        assert (!skid_header || header_skid.length == FRAG_LEN_W'(frag_beats));
        assert (!header_sent || (!skid && ((state == SEQ_TRIGGER && section == '0 && !short_frag)
                                           || (state == SEQ_TRAILER && short_frag))));
        assert (!header_sent || header_present.length == FRAG_LEN_W'(frag_beats));

        // fragment in transmission
        assert (!in_transmission || 32'(frag_len_q) == frag_beats);
        assert (!in_transmission || !skid || state != SEQ_TRIGGER || section != '0);
        assert (!in_transmission || !skid || state != SEQ_TRAILER || !short_frag);

        // wait and the ready cycles still needed
        assert (!desc_valid || desc_pop || 32'(wait_q) + cost <= 32'(frag_len_q));
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // a descriptor leaves with the first cycle of its own header beat
      if (CheckPop) begin
        assert (desc_pop == frag_start);
        assert (!desc_pop || (desc_valid && tdata[EVENT_W-1:0] == desc.event_number
                              && tdata[31:24] == FRAG_HEADER_MARKER));
      end
      // and within the bound once everything downstream is ready
      if (CheckBound) begin
        assert (wait_q < WaitW'(POP_BOUND));
      end
      if (CheckLength) begin
        assert (32'(wait_q) < 32'(frag_len_q) + 2);
      end
      if (CHECK == 3) begin
        cover (wait_q == WaitW'(POP_BOUND - 1));
        cover (desc_pop && desc.event_type == EVENT_NORMAL && !decision.reject);
      end
    end
  end

endmodule
