package gt_rin_pkg;

  import gt_pkg::*;

  // packet framing
  localparam int unsigned WORD_INDEX_W = $clog2(RL_PACKET_WORDS);
  localparam int unsigned TAG_INDEX = 1;
  localparam int unsigned TRAILER_INDEX = RL_PACKET_WORDS - 1;
  localparam int unsigned PAIRS_PER_CHANNEL = SAMPLES_PER_CHANNEL / 2;
  localparam int unsigned PAIR_W = $clog2(PAIRS_PER_CHANNEL);
  localparam int unsigned LENGTH_W = 12;
  localparam int unsigned MARKER_W = 8;

  // derandomizer geometry
  localparam int unsigned DERAND_ADDR_W = SLOT_W + CHANNEL_W;
  localparam int unsigned DERAND_DEPTH = NUM_SLOTS * DERAND_ENTRIES;
  localparam int unsigned DERAND_CHECK_W = gt_secded_pkg::check_width(DERAND_DATA_W);
  localparam int unsigned DERAND_CODE_W = DERAND_DATA_W + DERAND_CHECK_W;
  localparam int unsigned DERAND_MACRO_DEPTH = 256;
  localparam int unsigned DERAND_MACRO_WIDTH = 128;
  localparam int unsigned INJECT_BIT_W = 7;

  // channel buffer and decision pipeline
  localparam int unsigned BUFFER_ENTRIES = 3;
  localparam int unsigned BUFFER_INDEX_W = $clog2(BUFFER_ENTRIES);
  localparam int unsigned DECISION_STAGES = 5;
  localparam int unsigned RETIRE_STAGE = DECISION_STAGES - 1;
  localparam int unsigned SETTINGS_STAGE = 2;

  // One bit above the specified widths keeps S and W exact for a sample with
  // bit 15 set, which front ends never send.
  localparam int unsigned AMP_SUM_W = TIME_AMP_W + 1;
  localparam int unsigned WEIGHT_SUM_W = TIME_WEIGHT_W + 1;
  localparam int unsigned PRODUCT_W = TIME_WINDOW_W + AMP_SUM_W;

  typedef enum logic [1:0] {
    TOKEN_HEADER = 2'd0,
    TOKEN_TAG    = 2'd1,
    TOKEN_DATA   = 2'd2,
    TOKEN_END    = 2'd3
  } gt_rin_token_e;

  // outcome of a trailer, or of the length field on the tag token
  typedef enum logic [1:0] {
    CHECK_OK     = 2'd0,
    CHECK_CRC    = 2'd1,
    CHECK_LENGTH = 2'd2
  } gt_rin_check_e;

  // one packet word after framing, the word itself travels beside it
  typedef struct packed {
    gt_rin_token_e        kind;
    logic                 live;
    gt_rin_check_e        check;
    logic [CHANNEL_W-1:0] channel;
    logic [PAIR_W-1:0]    pair;
  } gt_rin_token_t;

  // a slot is ENDED from a good trailer until the last decision of its packet retires
  typedef enum logic [2:0] {
    SLOT_FREE    = 3'd0,
    SLOT_OPEN    = 3'd1,
    SLOT_FILLING = 3'd2,
    SLOT_ENDED   = 3'd3,
    SLOT_CLOSED  = 3'd4
  } gt_rin_slot_e;

  // suppression settings of one slot, resolved for this link at the broadcast
  typedef struct packed {
    logic                          keep_all;
    logic [SAMPLE_W-1:0]           threshold;
    logic [CHANNELS_PER_TOWER-1:0] force_mask;
    logic                          judge;
    logic                          drop;
  } gt_rin_zs_cfg_t;

  // channel timing settings of one slot
  typedef struct packed {
    logic [SAMPLE_W-1:0]      pedestal;
    logic [TIME_AMP_W-1:0]    amp_min;
    logic [TIME_WINDOW_W-1:0] window_low;
    logic [TIME_WINDOW_W-1:0] window_high;
  } gt_rin_time_cfg_t;

  // a complete channel waiting in the channel buffer, beside its samples
  typedef struct packed {
    logic [SAMPLE_W-1:0]  peak;
    logic [CHANNEL_W-1:0] channel;
    logic                 keep;
    logic                 forced;
    logic                 judged;
    logic                 droppable;
  } gt_rin_channel_t;

  // a channel in the decision pipeline
  typedef struct packed {
    logic                      first;
    logic [SLOT_W-1:0]         slot;
    logic [BUFFER_INDEX_W-1:0] entry;
  } gt_rin_decision_t;

  // a decision leaving the pipeline
  typedef struct packed {
    logic [SLOT_W-1:0]    slot;
    logic [CHANNEL_W-1:0] channel;
    logic                 kept;
    logic                 late;
  } gt_rin_retire_t;

  // what a slot is matched on
  typedef struct packed {
    logic [EVENT_W-1:0] event_number;
    logic [BUNCH_W-1:0] bunch;
  } gt_rin_tag_t;

  // sums of the packet whose decisions retire
  typedef struct packed {
    logic [KEPT_SUM_W-1:0]      kept_sum;
    logic [CHANNEL_COUNT_W-1:0] forced_count;
    logic [CHANNEL_COUNT_W-1:0] other_count;
    logic [CHANNEL_COUNT_W-1:0] late_count;
  } gt_rin_totals_t;

  typedef struct packed {
    logic [DERAND_ADDR_W-1:0] addr;
    gt_derand_entry_t         entry;
  } gt_rin_write_t;

endpackage
