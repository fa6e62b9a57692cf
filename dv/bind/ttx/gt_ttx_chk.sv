module gt_ttx_chk
  import gt_pkg::*;
// verilator lint_off UNUSEDSIGNAL
// a checker reads only the fields that it checks
(
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               bxa_capture,
    input logic                                               tpg_ttx_valid,
    input logic                                               tet_ttx_valid,
    input logic                                               clu_ttx_valid,
    input logic                                               met_ttx_valid,
    input logic           [NUM_TT_LANES-1:0][LINK_WORD_W-1:0] ttx_lane_data,
    input logic           [   NUM_LANES-1:0]                  ttx_lane_valid,
    input logic                                               snapshot,
    input gt_prim_t                                           prim_latest_q,
    input gt_sums_t                                           sums_latest_q,
    input gt_candidates_t                                     cand_latest_q,
    input gt_met_t                                            met_latest_q
);
  // verilator lint_on UNUSEDSIGNAL

  localparam int unsigned FrameWords = LANE_WORDS;
  localparam int unsigned HalfW = LINK_WORD_W / 2;

  function automatic logic [CRC16_W-1:0] crc16_bits(
      logic [CRC16_W-1:0] crc, logic [LINK_WORD_W-1:0] data, int unsigned width);
    for (int index = int'(width) - 1; index >= 0; index--) begin
      crc = {crc[14:0], 1'b0} ^ ({CRC16_W{crc[15] ^ data[index]}} & 16'h1021);
    end
    return crc;
  endfunction

  // the first edge can come at time zero, before the inputs are driven
  bit started_q;
  always_ff @(posedge clk) started_q <= 1'b1;

  valid_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> !$isunknown(
      {bxa_capture, tpg_ttx_valid, tet_ttx_valid, clu_ttx_valid, met_ttx_valid, ttx_lane_valid}
  ));

  lanes_together_a :
  assert property (@(posedge clk) disable iff (!rst_n) ttx_lane_valid[0] == ttx_lane_valid[1]);

  data_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) ttx_lane_valid[0] |-> !$isunknown(
      ttx_lane_data
  ))
  else $error("trigger output word unknown");

  // captures are at least one crossing apart, so frames never overlap
  capture_spacing_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      bxa_capture |=> !bxa_capture [* CYCLES_PER_XING - 1])
  else $error("two captures within one crossing");

  // word 0 exactly CAPTURE_TO_OUTPUT cycles after the capture, 8 words in a row
  frame_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      bxa_capture |-> ##CAPTURE_TO_OUTPUT ttx_lane_valid[0] [* FrameWords])
  else $error("frame not sent %0d cycles after its capture", CAPTURE_TO_OUTPUT);

  logic [CAPTURE_TO_OUTPUT-1:0] capture_history_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_history_q <= '0;
    end else begin
      capture_history_q <= {capture_history_q[CAPTURE_TO_OUTPUT-2:0], bxa_capture};
    end
  end

  frame_start_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && ttx_lane_valid[0] && !$past(
      ttx_lane_valid[0]
  ) |-> capture_history_q[CAPTURE_TO_OUTPUT-1])
  else $error("frame without a capture");

  // The k-th primitives and sums belong to the k-th capture, because every
  // capture gives exactly one of each. The snapshot of frame k must hold
  // the k-th of each, which shows that they are of the captured crossing
  // and arrived in time.
  int unsigned prim_count_q;
  int unsigned sums_count_q;
  int unsigned cand_count_q;
  int unsigned met_count_q;
  int unsigned snapshot_count_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prim_count_q     <= 0;
      sums_count_q     <= 0;
      cand_count_q     <= 0;
      met_count_q      <= 0;
      snapshot_count_q <= 0;
    end else begin
      prim_count_q     <= prim_count_q + int'(tpg_ttx_valid);
      sums_count_q     <= sums_count_q + int'(tet_ttx_valid);
      cand_count_q     <= cand_count_q + int'(clu_ttx_valid);
      met_count_q      <= met_count_q + int'(met_ttx_valid);
      snapshot_count_q <= snapshot_count_q + int'(snapshot);
    end
  end

  prim_in_time_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      snapshot |-> prim_count_q == snapshot_count_q + 1)
  else
    $error(
        "frame %0d takes primitives number %0d",
        $sampled(
            snapshot_count_q
        ) + 1,
        $sampled(
            prim_count_q
        )
    );

  sums_in_time_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      snapshot |-> sums_count_q == snapshot_count_q + 1)
  else
    $error(
        "frame %0d takes sums number %0d", $sampled(snapshot_count_q) + 1, $sampled(sums_count_q)
    );

  cand_in_time_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      snapshot |-> cand_count_q == snapshot_count_q + 1)
  else
    $error(
        "frame %0d takes candidates number %0d",
        $sampled(
            snapshot_count_q
        ) + 1,
        $sampled(
            cand_count_q
        )
    );

  met_in_time_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      snapshot |-> met_count_q == snapshot_count_q + 1)
  else
    $error(
        "frame %0d takes transverse-energy sums number %0d",
        $sampled(
            snapshot_count_q
        ) + 1,
        $sampled(
            met_count_q
        )
    );

  met_same_crossing_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      snapshot |-> met_latest_q.tag == prim_latest_q.tag)
  else
    $error(
        "primitives of crossing %0d with transverse-energy sums of crossing %0d",
        $sampled(
            prim_latest_q.tag.xing
        ),
        $sampled(
            met_latest_q.tag.xing
        )
    );

  cand_same_crossing_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      snapshot |-> cand_latest_q.tag == prim_latest_q.tag)
  else
    $error(
        "primitives of crossing %0d with candidates of crossing %0d",
        $sampled(
            prim_latest_q.tag.xing
        ),
        $sampled(
            cand_latest_q.tag.xing
        )
    );

  same_crossing_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      snapshot |-> prim_latest_q.tag == sums_latest_q.tag)
  else
    $error(
        "primitives of crossing %0d with sums of crossing %0d",
        $sampled(
            prim_latest_q.tag.xing
        ),
        $sampled(
            sums_latest_q.tag.xing
        )
    );

  // regular captures carry consecutive crossings
  next_crossing_a :
  assert property (@(posedge clk) disable iff (!rst_n) snapshot && $past(
      snapshot, CYCLES_PER_XING
  ) |-> prim_latest_q.tag.xing == $past(
      prim_latest_q.tag.xing, CYCLES_PER_XING
  ) + 1'b1)
  else $error("regular captures of crossings that are not consecutive");

  // lane crc recomputed from the words sent
  logic [NUM_TT_LANES-1:0][CRC16_W-1:0] crc_q;
  int unsigned word_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q <= 0;
      crc_q  <= {NUM_TT_LANES{16'hFFFF}};
    end else if (ttx_lane_valid[0]) begin
      word_q <= (word_q == FrameWords - 1) ? 0 : word_q + 1;
      for (int unsigned lane = 0; lane < NUM_TT_LANES; lane++) begin
        crc_q[lane] <= (word_q == FrameWords - 1) ? 16'hFFFF :
            crc16_bits(crc_q[lane], ttx_lane_data[lane], LINK_WORD_W);
      end
    end
  end

  for (genvar lane = 0; lane < NUM_TT_LANES; lane++) begin : g_lane
    crc_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        ttx_lane_valid[0] && word_q == FrameWords - 1 |->
        ttx_lane_data[lane][HalfW-1:0] == crc16_bits(
        crc_q[lane], LINK_WORD_W'(ttx_lane_data[lane][LINK_WORD_W-1:HalfW]), HalfW
    ))
    else $error("lane %0d crc wrong", lane);
  end

  // candidate lane: fixed zero fields, a count of at most eight, sum words
  // that agree on their enable and error bits and are zero while disabled,
  // and the bunch and BC0 tag of lane 0's word 5
  localparam int unsigned TagW = 1 + BUNCH_W;
  localparam int unsigned HeaderPadW = LINK_WORD_W - TagW - CAND_COUNT_W;
  localparam int unsigned TagWord = 5;
  localparam int unsigned MetWordX = 5;
  localparam int unsigned MetWordY = 6;
  localparam int unsigned MetPadW = LINK_WORD_W - 3 - MET_SUM_W;

  logic [TagW-1:0] cand_tag_q;
  always_ff @(posedge clk) begin
    if (ttx_lane_valid[0] && word_q == 0) begin
      cand_tag_q <= ttx_lane_data[CAND_LANE][LINK_WORD_W-1-:TagW];
    end
  end

  cand_header_a :
  assert property (@(posedge clk) disable iff (!rst_n) ttx_lane_valid[0] && word_q == 0 |->
      ttx_lane_data[CAND_LANE][CAND_COUNT_W+:HeaderPadW] == '0 &&
      ttx_lane_data[CAND_LANE][CAND_COUNT_W-1:0] <= CAND_COUNT_W'(MAX_CANDIDATES))
  else $error("candidate header 0x%08x", $sampled(ttx_lane_data[CAND_LANE]));

  logic [1:0] met_bits_q;
  always_ff @(posedge clk) begin
    if (ttx_lane_valid[0] && word_q == MetWordX) begin
      met_bits_q <= ttx_lane_data[CAND_LANE][LINK_WORD_W-1-:2];
    end
  end

  met_pad_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ttx_lane_valid[0] && (word_q == MetWordX || word_q == MetWordY) |->
      ttx_lane_data[CAND_LANE][MET_SUM_W+:MetPadW] == '0)
  else $error("sum word %0d 0x%08x", $sampled(word_q), $sampled(ttx_lane_data[CAND_LANE]));

  met_disabled_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ttx_lane_valid[0] && (word_q == MetWordX || word_q == MetWordY) &&
      !ttx_lane_data[CAND_LANE][LINK_WORD_W-1] |-> ttx_lane_data[CAND_LANE] == '0)
  else $error("sum word %0d not zero while disabled", $sampled(word_q));

  met_bits_agree_a :
  assert property (@(posedge clk) disable iff (!rst_n) ttx_lane_valid[0] && word_q == MetWordY |->
      ttx_lane_data[CAND_LANE][LINK_WORD_W-1-:2] == met_bits_q)
  else $error("sum words disagree on the enable or error bit");

  cand_crc_half_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ttx_lane_valid[0] && word_q == FrameWords - 1 |->
      ttx_lane_data[CAND_LANE][LINK_WORD_W-1:HalfW] == '0);

  cand_tag_a :
  assert property (@(posedge clk) disable iff (!rst_n) ttx_lane_valid[0] && word_q == TagWord |->
      ttx_lane_data[0][LINK_WORD_W-1-:TagW] == cand_tag_q)
  else $error("candidate lane and lane 0 name different crossings");

endmodule

bind gt_ttx gt_ttx_chk u_gt_ttx_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .bxa_capture   (bxa_capture),
    .tpg_ttx_valid (tpg_ttx_valid),
    .tet_ttx_valid (tet_ttx_valid),
    .clu_ttx_valid (clu_ttx_valid),
    .met_ttx_valid (met_ttx_valid),
    .ttx_lane_data (ttx_lane_data),
    .ttx_lane_valid(ttx_lane_valid),
    .snapshot      (snapshot),
    .prim_latest_q (prim_latest_q),
    .sums_latest_q (sums_latest_q),
    .cand_latest_q (cand_latest_q),
    .met_latest_q  (met_latest_q)
);
