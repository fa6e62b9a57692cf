package gt_l1b_pkg;

  import gt_pkg::*;

  // secded words
  localparam int unsigned WORD_DATA_W = 64;
  localparam int unsigned WORD_CODE_W = 72;
  localparam int unsigned PRIM_WORDS = 7;
  localparam int unsigned PRIM_TPG_WORDS = 5;
  localparam int unsigned PRIM_TET_WORDS = PRIM_WORDS - PRIM_TPG_WORDS;
  localparam int unsigned FLAG_WORDS = 3;
  localparam int unsigned CAND_WORDS = 3;
  localparam int unsigned PRIM_CODE_W = PRIM_WORDS * WORD_CODE_W;
  localparam int unsigned FLAG_CODE_W = FLAG_WORDS * WORD_CODE_W;
  localparam int unsigned CAND_CODE_W = CAND_WORDS * WORD_CODE_W;
  localparam int unsigned CAND_MET_WORD = 2;
  localparam int unsigned INJECT_BIT_W = 7;
  localparam int unsigned INJECT_WORD_W = 2;

  // buffer macros, 4 deep by 2 wide for the primitive part, 4 deep for the
  // flags and 4 deep for the candidates
  localparam int unsigned LB_MACRO_DEPTH = 256;
  localparam int unsigned LB_MACRO_WIDTH = 256;

  // fixed read phase of every crossing and the earliest slot broadcast phase
  localparam logic [PHASE_W-1:0] READ_PHASE = PHASE_W'(2);
  localparam logic [PHASE_W-1:0] BCAST_PHASE = PHASE_W'(3);

  // A slot is broadcast in the crossing after its L1A, so a shorter time-out
  // would close it before it opens.
  localparam logic [TIMEOUT_W-1:0] TIMEOUT_MIN = TIMEOUT_W'(2);

  // L1A FIFO records, four 64 x 256 macros
  localparam int unsigned FIFO_MACRO_DEPTH = 64;
  localparam int unsigned FIFO_MACRO_WIDTH = 256;
  localparam int unsigned PENDING_DEPTH = 4;
  localparam int unsigned PENDING_PTR_W = 2;

  // run queue
  localparam int unsigned RUN_DEPTH = 16;
  localparam int unsigned RUN_PTR_W = $clog2(RUN_DEPTH);
  localparam int unsigned RUN_COUNT_W = EVENT_W;

  // primitive part, words 0 to 4 come from the primitive generator
  typedef struct packed {
    logic [12:0]                      spare;
    logic [LB_STAMP_W-1:0]            stamp;
    logic                             bc0_tag;
    logic [BUNCH_W-1:0]               bunch;
    logic [NUM_TOWERS-1:0]            fine_grain;
    logic [NUM_TOWERS-1:0][CET_W-1:0] cet;
  } gt_l1b_prim_words_t;

  // primitive part, words 5 and 6 come from the total-energy sums
  typedef struct packed {
    logic [27:0]                          spare;
    logic                                 in_window;
    logic                                 above_max;
    logic                                 above_min;
    logic [TSUM_W-1:0]                    total;
    logic [NUM_QUADRANTS-1:0][QSUM_W-1:0] quadrant;
  } gt_l1b_sums_words_t;

  typedef struct packed {
    gt_l1b_sums_words_t sums;
    gt_l1b_prim_words_t prims;
  } gt_l1b_prim_part_t;

  typedef struct packed {
    logic [17:0]                spare;
    logic [LB_STAMP_W-1:0]      stamp;
    logic [NUM_HALO_PORTS-1:0]  halo_missing;
    logic [NUM_TOWERS-1:0]      tower_error;
    logic [NUM_TOWERS-1:0][1:0] class_code;
    logic [NUM_TOWERS-1:0][1:0] flag;
  } gt_l1b_flag_part_t;

  // candidate part, words 0 and 1 hold the candidates and word 2 the sums
  typedef struct packed {
    logic [1:0]                         spare;
    gt_met_sums_t                       met;
    logic [LB_STAMP_W-1:0]              stamp;
    logic [CAND_COUNT_W-1:0]            count;
    gt_candidate_t [MAX_CANDIDATES-1:0] cand;
  } gt_l1b_cand_part_t;

  localparam int unsigned WORD_COUNT_W = 3;

  // how a part read back
  typedef struct packed {
    logic [WORD_COUNT_W-1:0] corrected_words;
    logic                    double_error;
    logic                    stale;
  } gt_l1b_part_status_t;

  // decoded record of one crossing, served to the L1As of that crossing
  typedef struct packed {
    logic [XING_W-1:0]   xing;
    gt_l1b_part_status_t prim_status;
    gt_l1b_part_status_t flag_status;
    gt_l1b_part_status_t cand_status;
    gt_trigger_record_t  record;
  } gt_l1b_lookup_t;

  // L1A waiting for the record of its crossing
  typedef struct packed {
    logic [XING_W-1:0]  xing;
    gt_event_type_e     event_type;
    logic [EVENT_W-1:0] event_number;
    logic [BUNCH_W-1:0] bunch;
    logic [ORBIT_W-1:0] orbit;
    logic [SLOT_W-1:0]  slot;
    gt_cal_mark_t       cal;
  } gt_l1b_pending_t;

  // central slot table entry
  typedef struct packed {
    logic [EVENT_W-1:0]         event_number;
    logic [BUNCH_W-1:0]         bunch;
    logic [XING_W-1:0]          xing;
    logic                       calibration;
    logic [NUM_TOWERS-1:0][1:0] flag;
  } gt_l1b_slot_t;

endpackage
