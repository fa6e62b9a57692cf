package gt_evb_pkg;

  import gt_pkg::*;

  // block FIFO geometry, two beats per RAM row
  localparam int unsigned WORD_W = 32;
  localparam int unsigned BEAT_WORDS = BEAT_W / WORD_W;
  localparam int unsigned ROW_BEATS = 2;
  localparam int unsigned ROW_W = ROW_BEATS * BEAT_W;
  localparam int unsigned ROW_WORDS = ROW_BEATS * BEAT_WORDS;
  localparam int unsigned FIFO_ROWS = BLOCK_FIFO_BEATS / ROW_BEATS;
  localparam int unsigned FIFO_MACRO_DEPTH = 256;
  localparam int unsigned FIFO_MACRO_WIDTH = 256;
  localparam int unsigned ROW_PTR_W = BLOCK_PTR_W - 1;
  localparam int unsigned BEAT_PTR_W = BLOCK_PTR_W + 1;
  localparam int unsigned BLOCK_LEN_W = 8;
  localparam int unsigned LEN_QUEUE_DEPTH = L1A_FIFO_DEPTH;
  localparam int unsigned OUT_BUFFER_BEATS = 4;
  localparam int unsigned OUT_PTR_W = $clog2(OUT_BUFFER_BEATS);

  // block layout
  localparam int unsigned ENTRY_WORDS = SAMPLES_PER_CHANNEL * SAMPLE_W / WORD_W;
  localparam int unsigned LEAD_WORDS = 1 + LINKS_PER_BUILDER;
  localparam int unsigned TIMING_WORDS = LINKS_PER_BUILDER;
  localparam int unsigned TIMED_LEAD_WORDS = LEAD_WORDS + TIMING_WORDS;
  localparam int unsigned LEAD_BEATS = (LEAD_WORDS + BEAT_WORDS - 1) / BEAT_WORDS;
  localparam int unsigned TIMED_LEAD_BEATS = (TIMED_LEAD_WORDS + BEAT_WORDS - 1) / BEAT_WORDS;
  localparam int unsigned HEAD_ROWS = 2;
  // room for a timed lead behind the tail beat of a block that starts on an odd beat
  localparam int unsigned ACC_ROWS = 3;
  localparam int unsigned ACC_WORDS = ACC_ROWS * ROW_WORDS;
  localparam int unsigned FILL_W = $clog2(ACC_WORDS + 1);
  localparam int unsigned ROW_INDEX_W = 7;
  localparam int unsigned ENTRY_TOTAL_W = 8;
  localparam int unsigned TOWER_INDEX_W = $clog2(LINKS_PER_BUILDER);
  localparam int unsigned DED_BIT = 29;

  // derandomizer read lanes, lane l reads towers l, l + 2, ...
  localparam int unsigned READ_LANES = 2;
  localparam int unsigned LANE_TOWERS = LINKS_PER_BUILDER / READ_LANES;
  localparam int unsigned LANE_TOWER_W = $clog2(LANE_TOWERS);
  localparam int unsigned LANE_DEPTH = 16;
  localparam int unsigned LANE_PTR_W = $clog2(LANE_DEPTH);
  localparam int unsigned LANE_COUNT_W = $clog2(LANE_DEPTH + 1);

  // energy filter widths
  localparam int unsigned PART_SUM_W = KEPT_SUM_W + $clog2(LINKS_PER_BUILDER);
  localparam int unsigned PART_COUNT_W = CHANNEL_COUNT_W + $clog2(LINKS_PER_BUILDER);
  localparam int unsigned TOTAL_SUM_W = PART_SUM_W + $clog2(NUM_BUILDERS);
  localparam int unsigned TOTAL_COUNT_W = PART_COUNT_W + $clog2(NUM_BUILDERS);
  localparam int unsigned PRODUCT_W = TOTAL_COUNT_W + SAMPLE_W;
  localparam int unsigned ENERGY_RAW_W = FILTER_SUM_W + 1;
  localparam int unsigned DECISION_QUEUE_DEPTH = L1A_FIFO_DEPTH;

  typedef enum logic [2:0] {
    BUILD_IDLE    = 3'd0,
    BUILD_COUNT   = 3'd1,
    BUILD_SIZE    = 3'd2,
    BUILD_ROOM    = 3'd3,
    BUILD_FILL    = 3'd4,
    BUILD_HEAD    = 3'd5,
    BUILD_WRITTEN = 3'd6
  } gt_evb_build_e;

  // OK close of one link waiting for its builder's adder
  typedef struct packed {
    logic [SLOT_W-1:0]          slot;
    logic [KEPT_SUM_W-1:0]      kept_sum;
    logic [CHANNEL_COUNT_W-1:0] forced_count;
    logic [CHANNEL_COUNT_W-1:0] other_count;
  } gt_evb_hold_t;

  // partial sums of one builder's links for one slot
  typedef struct packed {
    logic [PART_SUM_W-1:0]   kept_sum;
    logic [PART_COUNT_W-1:0] forced_count;
    logic [PART_COUNT_W-1:0] other_count;
  } gt_evb_part_t;

  // derandomizer entry as read, in block word order
  typedef struct packed {
    logic                               double_error;
    logic [ENTRY_WORDS-1:0][WORD_W-1:0] words;
  } gt_evb_entry_t;

  typedef struct packed {
    logic [7:0]                        marker;
    logic [BLOCK_LEN_W-1:0]            beats;
    logic [LINKS_PER_BUILDER-1:0][1:0] status;
  } gt_evb_block_header_t;

  typedef struct packed {
    logic [1:0]                    flag;
    logic                          ded;
    logic [3:0]                    zero;
    logic [CHANNELS_PER_TOWER-1:0] kept_mask;
  } gt_evb_tower_word_t;

  typedef struct packed {
    logic [WORD_W-CHANNELS_PER_TOWER-1:0] zero;
    logic [CHANNELS_PER_TOWER-1:0]        late_mask;
  } gt_evb_timing_word_t;

  // decision as queued, widened to gt_decision_t on the way out
  typedef struct packed {
    logic                     timing;
    logic                     reject;
    logic                     incomplete;
    logic                     filter_enable;
    logic                     above_min;
    logic                     above_max;
    logic                     in_window;
    logic [FILTER_SUM_W-1:0]  energy;
    logic [TOTAL_COUNT_W-1:0] forced_count;
    logic [TOTAL_COUNT_W-1:0] other_count;
  } gt_evb_verdict_t;

endpackage
