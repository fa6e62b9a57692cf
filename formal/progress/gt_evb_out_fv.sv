module gt_evb_out_fv
  import gt_pkg::*;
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

  assign frag_start = tvalid && !held_q && !open_q;

  logic [FRAG_LEN_W-1:0] frag_len_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q     <= 1'b0;
      open_q     <= 1'b0;
      frag_len_q <= FRAG_LEN_W'(2);
    end else begin
      if (frag_start) begin
        frag_len_q <= tdata[96+:FRAG_LEN_W];
      end
      held_q <= tvalid && !tready;
      if (tvalid && !held_q) begin
        open_q <= !tlast;
      end
    end
  end

  // The groups are proved in tasks of their own, because the bound in the
  // fragment length alone takes most of the run. The cover task keeps all.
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
