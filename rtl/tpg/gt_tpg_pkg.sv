package gt_tpg_pkg;

  import gt_pkg::*;

  // filter arithmetic, each tap product in a low and a high part
  localparam int unsigned RAW_HISTORY = NUM_TAPS - 1;
  localparam int unsigned PRODUCT_W = STRIP_W + TAP_W;
  localparam int unsigned TAP_LOW_W = TAP_W / 2;
  localparam int unsigned TAP_HIGH_W = TAP_W - TAP_LOW_W;
  localparam int unsigned TAP_PART_LOW_W = STRIP_W + TAP_LOW_W;
  localparam int unsigned TAP_PART_HIGH_W = STRIP_W + TAP_HIGH_W + 1;
  localparam int unsigned PAIR_W = PRODUCT_W + 1;
  localparam int unsigned FIR_SUM_W = PRODUCT_W + 3;
  localparam int unsigned ERROR_COUNT_W = $clog2(ERROR_HOLD_XINGS);

  // tower arithmetic
  localparam int unsigned TOWER_SUM_W = ET_W + 3;
  localparam int unsigned STRIP_PAIR_W = FILT_W + 1;

  // fine grain, ratio times Et in parts of both
  localparam int unsigned FG_SCALED_W = RATIO_W + ET_W;
  localparam int unsigned FG_BEST_SCALE = 8;
  localparam int unsigned ET_PART_W = 8;
  localparam int unsigned ET_PARTS = ET_W / ET_PART_W;
  localparam int unsigned RATIO_PART_W = 4;
  localparam int unsigned RATIO_PARTS = RATIO_W / RATIO_PART_W;
  localparam int unsigned FG_PART_W = ET_PART_W + RATIO_PART_W;

  // compression, offset times slope in parts of both
  localparam int unsigned CMP_PRODUCT_W = ET_W + SLOPE_W;
  localparam int unsigned CMP_SUM_W = CMP_PRODUCT_W - SLOPE_FRAC + 1;
  localparam int unsigned SLOPE_PART_W = 4;
  localparam int unsigned SLOPE_PARTS = SLOPE_W / SLOPE_PART_W;
  localparam int unsigned CMP_PART_W = ET_PART_W + SLOPE_PART_W;

  // raw strip and its link flag, as held for the sweep
  typedef struct packed {
    logic                       flag;
    logic [STRIP_W-1:0] sample;
  } gt_tpg_strip_t;

  // raw history of one slot, sample[0] is the previous crossing
  typedef struct packed {
    logic [ERROR_COUNT_W-1:0]                    error_count;
    logic [RAW_HISTORY-1:0][STRIP_W-1:0] sample;
  } gt_tpg_raw_history_t;

  // filtered history of one slot
  typedef struct packed {
    logic [FILT_W-1:0] older;
    logic [FILT_W-1:0] last;
  } gt_tpg_filt_history_t;

  // peak finder result of one slot
  typedef struct packed {
    logic              error;
    logic [FILT_W-1:0] peak;
  } gt_tpg_peak_t;

  // slot control that travels beside the engine data
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic bc0_tag;
  } gt_tpg_slot_ctl_t;

  // adjacent slot pairs of a tower, and whether the first pair of the two
  // around slot 1 and of the two around slot 3 is the larger
  typedef struct packed {
    logic [1:0]                                   first_larger;
    logic [SLOTS_PER_TOWER-2:0][STRIP_PAIR_W-1:0] adjacent;
  } gt_tpg_fg_pairs_t;

  // fine-grain stage copy
  typedef struct packed {
    logic [RATIO_W-1:0] ratio;
    logic [ET_W-1:0]    min_et;
  } gt_tpg_fg_cfg_t;

  // register reset values of the trigger-path settings
  function automatic gt_tpg_cfg_t tpg_cfg_reset();
    gt_tpg_cfg_t cfg;
    cfg = '0;
    for (int s = 0; s < NUM_STRIPS; s++) begin
      cfg.strip_map[s] = STRIP_INDEX_W'(s);
    end
    cfg.taps[0]  = TAP_W'(1);
    cfg.fg_ratio = RATIO_W'(230);
    for (int j = 0; j < NUM_SEGMENTS; j++) begin
      cfg.segment[j].start = ET_W'(4096 * j);
      cfg.segment[j].base  = CET_W'(16 * j);
      cfg.segment[j].slope = SLOPE_W'(1);
    end
    return cfg;
  endfunction

endpackage
