package gt_evb_out_pkg;
  import gt_pkg::*;

  localparam int unsigned WORD_W = 32;
  localparam int unsigned BEAT_WORDS = BEAT_W / WORD_W;
  localparam int unsigned BLOCK_LEN_W = 8;
  localparam int unsigned BUILDER_W = $clog2(NUM_BUILDERS);
  localparam int unsigned TRIGGER_BEATS = 4;
  localparam int unsigned FLAG_BEATS = 2;
  localparam int unsigned SECTION_INDEX_W = 2;

  localparam int unsigned CAND_BEATS = CAND_BLOCK_BEATS;
  localparam int unsigned MET_WORD_ZERO_W = WORD_W - 3 - MET_SUM_W;

  // header, trigger, flag and candidate blocks and trailer around the data blocks
  localparam int unsigned FIXED_BEATS = 1 + TRIGGER_BEATS + FLAG_BEATS + CAND_BEATS + 1;
  localparam logic [FRAG_LEN_W-1:0] SHORT_FRAG_BEATS = FRAG_LEN_W'(2);

  // normal fragments of events with channel timing, whose data blocks carry timing words
  localparam logic [FRAG_VERSION_W-1:0] FRAG_VERSION_TIMING = 4'd2;

  typedef enum logic [1:0] {
    BEAT_HEADER  = 2'd0,
    BEAT_BODY    = 2'd1,
    BEAT_TRAILER = 2'd2
  } gt_evb_out_beat_e;

  // one beat handed from the sequencer to the stream, a trailer carries no data yet
  typedef struct packed {
    gt_evb_out_beat_e  kind;
    logic              decision_pop;
    logic [BEAT_W-1:0] data;
  } gt_evb_out_beat_t;

  typedef struct packed {
    logic [WORD_W-1:0]     reserved;
    logic [WORD_W-2:0]     zero;
    logic                  truncated;
    logic [7:0]            marker;
    logic [7:0]            spare;
    logic [FRAG_LEN_W-1:0] length;
    logic [WORD_W-1:0]     crc;
  } gt_evb_out_trailer_t;

  typedef enum logic [2:0] {
    SEQ_IDLE    = 3'd0,
    SEQ_DECIDE  = 3'd1,
    SEQ_HEADER  = 3'd2,
    SEQ_TRIGGER = 3'd3,
    SEQ_FLAG    = 3'd4,
    SEQ_CAND    = 3'd5,
    SEQ_BLOCK   = 3'd6,
    SEQ_TRAILER = 3'd7
  } gt_evb_out_seq_e;

endpackage
