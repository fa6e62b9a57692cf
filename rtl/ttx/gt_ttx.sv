module gt_ttx
  import gt_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               bxa_capture,
    input  gt_prim_t                                           tpg_ttx_prim,
    input  logic                                               tpg_ttx_valid,
    input  gt_sums_t                                           tet_ttx_sums,
    input  logic                                               tet_ttx_valid,
    input  gt_candidates_t                                     clu_ttx_cand,
    input  logic                                               clu_ttx_valid,
    input  gt_met_t                                            met_ttx_sums,
    input  logic                                               met_ttx_valid,
    output logic           [NUM_TT_LANES-1:0][LINK_WORD_W-1:0] ttx_lane_data,
    output logic           [   NUM_LANES-1:0]                  ttx_lane_valid
);

  // The frame is taken from the newest primitives, sums, candidates and
  // transverse-energy sums in the snapshot cycle, so all four must arrive
  // between capture + 18 and capture + 25. The next snapshot lands before
  // word 7 leaves, so the error bits of word 7 are held from the first word
  // on.
  localparam int unsigned SnapshotDelay = CAPTURE_TO_OUTPUT - 3;
  localparam int unsigned StartDelay = CAPTURE_TO_OUTPUT - 1;
  localparam int unsigned WordW = $clog2(LANE_WORDS);
  localparam int unsigned HalfW = LINK_WORD_W / 2;
  localparam int unsigned CetPerWord = LINK_WORD_W / CET_W;
  localparam int unsigned TowersPerLane = NUM_TOWERS / NUM_LANES;
  localparam logic [WordW-1:0] LastWord = WordW'(LANE_WORDS - 1);
  localparam logic [CRC16_W-1:0] CrcInit = 16'hFFFF;
  localparam int unsigned CandPerWord = LINK_WORD_W / CAND_W;
  localparam int unsigned CandHeaderPadW = LINK_WORD_W - 1 - BUNCH_W - CAND_COUNT_W;
  localparam int unsigned CandWords = MAX_CANDIDATES / CandPerWord;
  localparam int unsigned CandPairW = $clog2(CandWords);
  localparam int unsigned MetPadW = LINK_WORD_W - 3 - MET_SUM_W;

  typedef enum logic [WordW-1:0] {
    WORD_CET0  = 3'd0,
    WORD_CET1  = 3'd1,
    WORD_CET2  = 3'd2,
    WORD_CET3  = 3'd3,
    WORD_FG    = 3'd4,
    WORD_SUMS0 = 3'd5,
    WORD_SUMS1 = 3'd6,
    WORD_CRC   = 3'd7
  } word_e;

  logic           [  StartDelay-1:0]                  capture_delay_q;
  logic                                               snapshot;
  logic                                               start;

  gt_prim_t                                           prim_latest_q;
  gt_sums_t                                           sums_latest_q;
  gt_candidates_t                                     cand_latest_q;
  gt_met_t                                            met_latest_q;
  // verilator lint_off UNUSEDSIGNAL
  // the crossing count and the tag of the sums are not sent
  gt_prim_t                                           prim_frame_q;
  gt_sums_t                                           sums_frame_q;
  gt_candidates_t                                     cand_frame_q;
  gt_met_t                                            met_frame_q;
  // verilator lint_on UNUSEDSIGNAL

  logic                                               frame_active_q;
  logic           [       WordW-1:0]                  word_q;
  logic           [       WordW-1:0]                  word_sel;
  logic                                               word_send;

  logic           [NUM_TT_LANES-1:0][LINK_WORD_W-1:0] lane_word;
  logic           [NUM_TT_LANES-1:0][    CRC16_W-1:0] lane_crc_in;
  logic           [NUM_TT_LANES-1:0][    CRC16_W-1:0] lane_crc_word;
  logic           [NUM_TT_LANES-1:0][    CRC16_W-1:0] lane_crc_final;
  logic           [NUM_TT_LANES-1:0][    CRC16_W-1:0] lane_crc_q;
  logic           [NUM_TT_LANES-1:0][      HalfW-1:0] lane_error_half;
  logic           [  NUM_TOWERS-1:0]                  error_hold_q;
  logic           [ LINK_WORD_W-1:0]                  cand_word;
  logic           [   CandPairW-1:0]                  cand_pair;

  logic           [NUM_TT_LANES-1:0][LINK_WORD_W-1:0] lane_data_q;
  logic                                               lane_valid_q;

  // capture delay
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_delay_q <= '0;
    end else begin
      capture_delay_q <= {capture_delay_q[StartDelay-2:0], bxa_capture};
    end
  end

  assign snapshot = capture_delay_q[SnapshotDelay-1];
  assign start    = capture_delay_q[StartDelay-1];

  // newest results
  always_ff @(posedge clk) begin
    if (tpg_ttx_valid) begin
      prim_latest_q <= tpg_ttx_prim;
    end
  end

  always_ff @(posedge clk) begin
    if (tet_ttx_valid) begin
      sums_latest_q <= tet_ttx_sums;
    end
  end

  always_ff @(posedge clk) begin
    if (clu_ttx_valid) begin
      cand_latest_q <= clu_ttx_cand;
    end
  end

  always_ff @(posedge clk) begin
    if (met_ttx_valid) begin
      met_latest_q <= met_ttx_sums;
    end
  end

  // frame snapshot
  always_ff @(posedge clk) begin
    if (snapshot) begin
      prim_frame_q <= prim_latest_q;
      sums_frame_q <= sums_latest_q;
      cand_frame_q <= cand_latest_q;
      met_frame_q  <= met_latest_q;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      error_hold_q <= prim_frame_q.tower_error;
    end
  end

  // word sequencer
  assign word_send = start || frame_active_q;
  assign word_sel  = start ? WordW'(WORD_CET0) : word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_active_q <= 1'b0;
      word_q         <= '0;
    end else if (word_send) begin
      frame_active_q <= word_sel != LastWord;
      word_q         <= word_sel + 1'b1;
    end
  end

  // candidate lane: header, four words of two candidates, the two
  // transverse-energy sum words, crc
  assign cand_pair = CandPairW'(word_sel - 1'b1);

  always_comb begin
    cand_word = '0;
    if (word_sel == WordW'(WORD_CET0)) begin
      cand_word = {
        cand_frame_q.tag.bc0_tag, cand_frame_q.tag.bunch, CandHeaderPadW'(0), cand_frame_q.count
      };
    end else if (word_sel <= WordW'(CandWords)) begin
      for (int unsigned j = 0; j < CandPerWord; j++) begin
        cand_word[j*CAND_W+:CAND_W] = cand_frame_q.cand[CandPerWord*cand_pair+j];
      end
    end else if (word_sel == WordW'(WORD_SUMS0)) begin
      cand_word = {
        met_frame_q.sums.enable,
        met_frame_q.sums.error,
        met_frame_q.sums.saturated_x,
        MetPadW'(0),
        met_frame_q.sums.ex
      };
    end else if (word_sel == WordW'(WORD_SUMS1)) begin
      cand_word = {
        met_frame_q.sums.enable,
        met_frame_q.sums.error,
        met_frame_q.sums.saturated_y,
        MetPadW'(0),
        met_frame_q.sums.ey
      };
    end else if (word_sel == LastWord) begin
      cand_word = {HalfW'(0), lane_crc_final[CAND_LANE]};
    end
  end

  // lane words
  always_comb begin
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      lane_error_half[lane] = error_hold_q[lane*HalfW+:HalfW];
    end
    lane_error_half[CAND_LANE] = '0;

    lane_word = '0;
    case (word_e'(word_sel))
      WORD_CET0, WORD_CET1, WORD_CET2, WORD_CET3: begin
        for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
          for (int unsigned j = 0; j < CetPerWord; j++) begin
            lane_word[lane][j*CET_W+:CET_W] =
                prim_frame_q.cet[lane*TowersPerLane+int'(word_sel[1:0])*CetPerWord+j];
          end
        end
      end
      WORD_FG: begin
        lane_word[0] = prim_frame_q.fine_grain;
        lane_word[1] = LINK_WORD_W'(sums_frame_q.total);
      end
      WORD_SUMS0: begin
        lane_word[0] = {prim_frame_q.tag.bc0_tag, prim_frame_q.tag.bunch, sums_frame_q.quadrant[0]};
        lane_word[1] = LINK_WORD_W'(sums_frame_q.quadrant[2]);
      end
      WORD_SUMS1: begin
        lane_word[0] = {
          sums_frame_q.in_window,
          sums_frame_q.above_max,
          sums_frame_q.above_min,
          10'b0,
          sums_frame_q.quadrant[1]
        };
        lane_word[1] = LINK_WORD_W'(sums_frame_q.quadrant[3]);
      end
      default: begin
        for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
          lane_word[lane] = {lane_error_half[lane], lane_crc_final[lane]};
        end
      end
    endcase

    lane_word[CAND_LANE] = cand_word;
  end

  // lane crc, words 0 to 6 then the error half of word 7
  assign lane_crc_in = start ? {NUM_TT_LANES{CrcInit}} : lane_crc_q;

  for (genvar lane = 0; lane < NUM_TT_LANES; lane++) begin : g_lane_crc
    gt_crc16_w32 u_crc_word (
        .crc_in (lane_crc_in[lane]),
        .data   (lane_word[lane]),
        .crc_out(lane_crc_word[lane])
    );

    gt_crc16_w16 u_crc_final (
        .crc_in (lane_crc_q[lane]),
        .data   (lane_error_half[lane]),
        .crc_out(lane_crc_final[lane])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_crc_q <= {NUM_TT_LANES{CrcInit}};
    end else if (word_send) begin
      lane_crc_q <= lane_crc_word;
    end
  end

  // output registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_q <= 1'b0;
      lane_data_q  <= '0;
    end else begin
      lane_valid_q <= word_send;
      if (word_send) begin
        lane_data_q <= lane_word;
      end
    end
  end

  assign ttx_lane_data  = lane_data_q;
  assign ttx_lane_valid = {NUM_LANES{lane_valid_q}};

endmodule
