module gt_rin_parse
  import gt_pkg::*;
  import gt_rin_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            tcd_resync,
    input  logic          [LINK_WORD_W-1:0] rl_rin_data,
    input  logic                            rl_rin_valid,
    output logic                            parse_token_valid_s1,
    output gt_rin_token_t                   parse_token_s1,
    output logic          [LINK_WORD_W-1:0] parse_word_s1,
    output logic          [    EVENT_W-1:0] parse_event,
    output logic                            parse_stray_s1
);

  localparam logic [WORD_INDEX_W-1:0] TagIndex = WORD_INDEX_W'(TAG_INDEX);
  localparam logic [WORD_INDEX_W-1:0] TrailerIndex = WORD_INDEX_W'(TRAILER_INDEX);
  localparam logic [PAIR_W-1:0] LastPair = PAIR_W'(PAIRS_PER_CHANNEL - 1);
  localparam logic [LENGTH_W-1:0] DataLength = LENGTH_W'(RL_DATA_WORDS);
  localparam logic [CRC16_W-1:0] CrcInit = 16'hFFFF;

  logic                             word_valid_s0;
  logic          [ LINK_WORD_W-1:0] word_s0;

  logic                             is_header;
  logic                             is_trailer;
  logic                             length_bad;
  logic                             crc_bad;
  logic          [     CRC16_W-1:0] crc_in;
  logic          [     CRC16_W-1:0] crc_next;

  logic                             active_q;
  logic                             live_q;
  logic          [WORD_INDEX_W-1:0] index_q;
  logic          [   CHANNEL_W-1:0] channel_q;
  logic          [      PAIR_W-1:0] pair_q;
  logic          [     CRC16_W-1:0] crc_q;
  logic          [     EVENT_W-1:0] event_q;

  logic                             active_d;
  logic                             live_d;
  logic          [WORD_INDEX_W-1:0] index_d;
  logic          [   CHANNEL_W-1:0] channel_d;
  logic          [      PAIR_W-1:0] pair_d;
  logic                             crc_load;
  logic                             token_valid_d;
  gt_rin_token_t                    token_d;
  logic                             stray_d;

  // input register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_s0 <= 1'b0;
    end else begin
      word_valid_s0 <= rl_rin_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rl_rin_valid) begin
      word_s0 <= rl_rin_data;
    end
  end

  // word checks
  assign is_header = word_s0[LINK_WORD_W-1-:MARKER_W] == RL_HEADER_MARKER;
  assign is_trailer = word_s0[LINK_WORD_W-1-:MARKER_W] == RL_TRAILER_MARKER;
  assign length_bad = word_s0[LENGTH_W-1:0] != DataLength;
  assign crc_bad = word_s0[CRC16_W-1:0] != crc_q;

  assign crc_in = is_header ? CrcInit : crc_q;

  gt_crc16_w32 u_crc (
      .crc_in (crc_in),
      .data   (word_s0),
      .crc_out(crc_next)
  );

  // framing
  always_comb begin
    active_d        = active_q;
    live_d          = live_q;
    index_d         = index_q;
    channel_d       = channel_q;
    pair_d          = pair_q;
    crc_load        = 1'b0;
    token_valid_d   = 1'b0;
    stray_d         = 1'b0;

    token_d         = '0;
    token_d.live    = live_q;
    token_d.channel = channel_q;
    token_d.pair    = pair_q;

    if (word_valid_s0) begin
      if (is_header) begin
        // a header anywhere starts a new packet
        token_valid_d = 1'b1;
        token_d.kind  = TOKEN_HEADER;
        token_d.live  = 1'b1;
        active_d      = 1'b1;
        live_d        = 1'b1;
        index_d       = TagIndex;
        channel_d     = '0;
        pair_d        = '0;
        crc_load      = 1'b1;
      end else if (!active_q) begin
        stray_d = 1'b1;
      end else if (index_q == TrailerIndex) begin
        token_valid_d = 1'b1;
        token_d.kind  = TOKEN_END;
        token_d.check = !is_trailer ? CHECK_LENGTH : crc_bad ? CHECK_CRC : CHECK_OK;
        active_d      = 1'b0;
      end else if (is_trailer) begin
        token_valid_d = 1'b1;
        token_d.kind  = TOKEN_END;
        token_d.check = CHECK_LENGTH;
        active_d      = 1'b0;
      end else if (index_q == TagIndex) begin
        token_valid_d = 1'b1;
        token_d.kind  = TOKEN_TAG;
        token_d.check = length_bad ? CHECK_LENGTH : CHECK_OK;
        index_d       = index_q + 1'b1;
        crc_load      = 1'b1;
      end else begin
        token_valid_d = 1'b1;
        token_d.kind  = TOKEN_DATA;
        index_d       = index_q + 1'b1;
        pair_d        = pair_q == LastPair ? '0 : pair_q + 1'b1;
        channel_d     = pair_q == LastPair ? channel_q + 1'b1 : channel_q;
        crc_load      = 1'b1;
      end
    end

    // Resync drops the packet in progress, including a header in this cycle,
    // so the rest of it is framed but can take no slot.
    if (tcd_resync) begin
      live_d        = 1'b0;
      token_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q  <= 1'b0;
      live_q    <= 1'b0;
      index_q   <= '0;
      channel_q <= '0;
      pair_q    <= '0;
    end else begin
      active_q  <= active_d;
      live_q    <= live_d;
      index_q   <= index_d;
      channel_q <= channel_d;
      pair_q    <= pair_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= CrcInit;
    end else if (crc_load) begin
      crc_q <= crc_next;
    end
  end

  // The event number changes only with the next header, which comes at
  // least one cycle after word 1, so it is still this packet's while its
  // tag token is compared.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
    end else if (word_valid_s0 && is_header) begin
      event_q <= word_s0[EVENT_W-1:0];
    end
  end

  // token register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parse_token_valid_s1 <= 1'b0;
      parse_token_s1       <= '0;
      parse_stray_s1       <= 1'b0;
    end else begin
      parse_token_valid_s1 <= token_valid_d;
      parse_stray_s1       <= stray_d;
      if (token_valid_d) begin
        parse_token_s1 <= token_d;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (token_valid_d) begin
      parse_word_s1 <= word_s0;
    end
  end

  assign parse_event = event_q;

endmodule
