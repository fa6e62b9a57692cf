package gt_pkg;

  // tile geometry
  localparam int unsigned NUM_ROWS = 4;
  localparam int unsigned NUM_COLS = 8;
  localparam int unsigned NUM_TOWERS = NUM_ROWS * NUM_COLS;
  localparam int unsigned TOWER_W = $clog2(NUM_TOWERS);
  localparam int unsigned NUM_LINKS = NUM_TOWERS;
  localparam int unsigned LINK_W = $clog2(NUM_LINKS);
  localparam int unsigned STRIPS_PER_LINK = 5;
  localparam int unsigned NUM_STRIPS = NUM_LINKS * STRIPS_PER_LINK;
  localparam int unsigned STRIP_INDEX_W = 8;
  localparam int unsigned CHANNELS_PER_TOWER = 25;
  localparam int unsigned SAMPLES_PER_CHANNEL = 6;

  // crossing timing
  localparam int unsigned CYCLES_PER_XING = 8;
  localparam int unsigned PHASE_W = 3;
  localparam int unsigned BUNCH_W = 12;
  localparam int unsigned ORBIT_W = 32;
  localparam int unsigned ORBIT_LEN_W = 13;
  localparam int unsigned XING_W = 16;
  localparam int unsigned EVENT_W = 24;
  localparam int unsigned ORBIT_LEN_MIN = 64;
  localparam int unsigned ORBIT_LEN_MAX = 4096;

  // fast-command word
  localparam int unsigned FC_W = 4;
  localparam int unsigned FC_L1A = 0;
  localparam int unsigned FC_BC0 = 1;
  localparam int unsigned FC_RESYNC = 2;
  localparam int unsigned FC_ECR = 3;

  // trigger link frame
  localparam int unsigned LINK_WORD_W = 32;
  localparam int unsigned FRAME_WORDS = 8;
  localparam int unsigned STRIP_W = 14;
  localparam logic [7:0] SYNC_MARKER = 8'hBC;
  localparam int unsigned CRC16_W = 16;
  localparam int unsigned UNLOCK_COUNT_W = 4;

  // alignment
  localparam int unsigned DELAY_W = 4;
  localparam int unsigned RING_DEPTH = 16;
  localparam int unsigned HIST_ENTRIES = 256;
  localparam int unsigned HIST_INDEX_W = 8;
  localparam int unsigned HIST_COUNT_W = 8;
  localparam int unsigned HIST_ORBITS_W = 8;

  // primitive generator
  localparam int unsigned NUM_ENGINES = 20;
  localparam int unsigned SLOTS_PER_ENGINE = 8;
  localparam int unsigned SLOTS_PER_TOWER = STRIPS_PER_LINK;
  localparam int unsigned NUM_TAPS = 6;
  localparam int unsigned TAP_W = 10;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned FILT_W = 16;
  localparam int unsigned ET_W = 16;
  localparam int unsigned CET_W = 8;
  localparam int unsigned RATIO_W = 8;
  localparam int unsigned NUM_SEGMENTS = 16;
  localparam int unsigned SEGMENT_W = $clog2(NUM_SEGMENTS);
  localparam int unsigned SLOPE_W = 12;
  localparam int unsigned SLOPE_FRAC = 8;
  localparam int unsigned ERROR_HOLD_XINGS = 8;

  // total energy
  localparam int unsigned NUM_QUADRANTS = 4;
  localparam int unsigned QSUM_W = 19;
  localparam int unsigned TSUM_W = 21;
  localparam int unsigned OFFSET_W = 22;

  // cluster finder
  localparam int unsigned MAX_CANDIDATES = 8;
  localparam int unsigned CAND_COUNT_W = $clog2(MAX_CANDIDATES + 1);
  localparam int unsigned CLUSTER_SUM_W = 20;
  localparam int unsigned CAND_ENERGY_W = 8;
  localparam int unsigned ISO_FRAC_W = 8;
  localparam int unsigned CAND_W = 16;

  // missing transverse energy
  localparam int unsigned MET_COEF_W = 12;
  localparam int unsigned MET_COEF_FRAC = 10;
  localparam int unsigned MET_PRODUCT_W = ET_W + MET_COEF_W;
  localparam int unsigned MET_FULL_W = MET_PRODUCT_W + TOWER_W;
  localparam int unsigned MET_SUM_W = 24;
  localparam int unsigned MET_SHIFT_W = 4;

  // trigger output: lanes 0 and 1 carry the primitives and sums, lane 2 the
  // candidates, and one valid covers all three
  localparam int unsigned NUM_LANES = 2;
  localparam int unsigned CAND_LANE = NUM_LANES;
  localparam int unsigned NUM_TT_LANES = NUM_LANES + 1;
  localparam int unsigned LANE_WORDS = 8;
  localparam int unsigned TRIGGER_LATENCY = 32;
  // The capture runs a cycle behind the capture phase at the ports, because
  // the fast commands and trigger links are registered there, so the first
  // word leaves 29 cycles after it to keep 30 cycles at the ports.
  localparam int unsigned CAPTURE_TO_OUTPUT = 29;

  // selective readout
  localparam int unsigned NUM_HALO_PORTS = 8;
  localparam int unsigned HALO_EDGE_NS = NUM_COLS;
  localparam int unsigned HALO_EDGE_EW = NUM_ROWS;
  localparam int unsigned HALO_EDGE_MAX = NUM_COLS;
  localparam int unsigned DEADLINE_W = 4;
  localparam int unsigned HALO_RING_DEPTH = 16;

  typedef enum logic [2:0] {
    HALO_N  = 3'd0,
    HALO_NE = 3'd1,
    HALO_E  = 3'd2,
    HALO_SE = 3'd3,
    HALO_S  = 3'd4,
    HALO_SW = 3'd5,
    HALO_W  = 3'd6,
    HALO_NW = 3'd7
  } gt_halo_dir_e;

  typedef enum logic [1:0] {
    CLASS_LOW    = 2'd0,
    CLASS_MEDIUM = 2'd1,
    CLASS_HIGH   = 2'd2
  } gt_class_e;

  typedef enum logic [1:0] {
    FLAG_LOW     = 2'd0,
    FLAG_MEDIUM  = 2'd1,
    FLAG_HIGH_NB = 2'd2,
    FLAG_FORCED  = 2'd3
  } gt_flag_e;

  // latency buffer and events
  localparam int unsigned LB_DEPTH = 1024;
  localparam int unsigned LB_INDEX_W = 10;
  localparam int unsigned LB_STAMP_W = XING_W - LB_INDEX_W;
  localparam int unsigned LATENCY_MAX = 960;
  localparam int unsigned L1A_FIFO_DEPTH = 64;
  localparam int unsigned L1A_FIFO_PTR_W = 6;
  localparam int unsigned NUM_SLOTS = 8;
  localparam int unsigned SLOT_W = 3;

  // readout links
  localparam int unsigned RL_DATA_WORDS = 75;
  localparam int unsigned RL_PACKET_WORDS = RL_DATA_WORDS + 3;
  localparam int unsigned SAMPLE_W = 16;
  localparam logic [7:0] RL_HEADER_MARKER = 8'hA5;
  localparam logic [7:0] RL_TRAILER_MARKER = 8'hDA;
  localparam int unsigned TIMEOUT_W = 8;
  localparam int unsigned KEPT_SUM_W = 21;
  localparam int unsigned CHANNEL_COUNT_W = 5;
  localparam int unsigned CHANNEL_W = 5;
  localparam int unsigned DERAND_ENTRIES = 32;
  localparam int unsigned DERAND_DATA_W = 104;

  // channel timing
  localparam int unsigned TIME_WINDOW_W = 8;
  localparam int unsigned TIME_AMP_W = 18;
  localparam int unsigned TIME_WEIGHT_W = 19;
  localparam int unsigned TIME_FRACTION_W = 5;

  // event builder and output
  localparam int unsigned NUM_BUILDERS = NUM_ROWS;
  localparam int unsigned LINKS_PER_BUILDER = NUM_COLS;
  localparam int unsigned BEAT_W = 128;
  localparam int unsigned BEAT_BYTES = BEAT_W / 8;
  localparam int unsigned BLOCK_FIFO_BEATS = 1024;
  localparam int unsigned BLOCK_PTR_W = 10;
  localparam int unsigned FILTER_SUM_W = 28;
  localparam int unsigned FRAG_LEN_W = 16;
  localparam logic [7:0] FRAG_HEADER_MARKER = 8'hF0;
  localparam logic [7:0] FRAG_TRAILER_MARKER = 8'hF1;
  localparam logic [7:0] BLOCK_MARKER = 8'hB0;
  localparam logic [7:0] CAND_BLOCK_MARKER = 8'hC0;
  localparam int unsigned FRAG_VERSION_W = 4;
  localparam logic [FRAG_VERSION_W-1:0] FRAG_VERSION = 4'd1;
  localparam int unsigned CAND_BLOCK_BEATS = 2;

  // local-DAQ port
  localparam int unsigned LDQ_WORD_W = 32;
  localparam int unsigned LDQ_WORDS_PER_BEAT = BEAT_W / LDQ_WORD_W;
  localparam int unsigned LDQ_BUFFER_BEATS = 1024;
  localparam int unsigned LDQ_FILL_W = $clog2(LDQ_BUFFER_BEATS) + 1;
  localparam int unsigned LDQ_PRESCALE_W = 16;
  localparam int unsigned LDQ_COUNT_W = 32;

  typedef enum logic [2:0] {
    THROTTLE_READY       = 3'd0,
    THROTTLE_WARNING     = 3'd1,
    THROTTLE_BUSY        = 3'd2,
    THROTTLE_FULL        = 3'd3,
    THROTTLE_OUT_OF_SYNC = 3'd4
  } gt_throttle_e;

  typedef enum logic [2:0] {
    EVENT_NORMAL   = 3'd0,
    EVENT_EMPTY    = 3'd1,
    EVENT_REJECTED = 3'd2,
    EVENT_LOST     = 3'd3,
    EVENT_FLUSHED  = 3'd4
  } gt_event_type_e;

  // fragment header status, built by the output handler and read by the local-DAQ port
  typedef struct packed {
    logic [1:0] zero;
    logic       met_enable;
    logic       calibration;
    logic       cand_bad;
    logic       cand_single;
    logic       renumbered;
    logic       incomplete;
    logic       in_window;
    logic       above_max;
    logic       above_min;
    logic       filter_enable;
    logic       flag_bad;
    logic       flag_single;
    logic       prim_bad;
    logic       prim_single;
  } gt_frag_status_t;

  // fragment header beat, words 3 down to 0
  typedef struct packed {
    gt_frag_status_t           status;
    logic [FRAG_LEN_W-1:0]     length;
    logic [ORBIT_W-1:0]        orbit;
    gt_event_type_e            event_type;
    logic [FRAG_VERSION_W-1:0] version;
    logic [12:0]               zero;
    logic [BUNCH_W-1:0]        bunch;
    logic [7:0]                marker;
    logic [EVENT_W-1:0]        event_number;
  } gt_frag_header_t;

  // timing broadcast from the timing unit, valid every cycle
  typedef struct packed {
    logic               running;
    logic               xing_start;
    logic [PHASE_W-1:0] phase;
    logic [BUNCH_W-1:0] bunch;
    logic [ORBIT_W-1:0] orbit;
    logic [XING_W-1:0]  xing;
    logic               bc0;
    logic               l1a;
    logic               resync;
    logic               ecr;
  } gt_timing_t;

  // one trigger link record, produced once per frame
  typedef struct packed {
    logic                                    unlocked;
    logic                                    error;
    logic                                    bc0;
    logic [BUNCH_W-1:0]                      bunch;
    logic [STRIPS_PER_LINK-1:0][STRIP_W-1:0] strips;
  } gt_link_rec_t;

  // per-link error events for the counters, one-cycle pulses
  typedef struct packed {
    logic bad_frame;
    logic lock_lost;
    logic mismatch;
  } gt_tl_events_t;

  // aligned crossing handed from alignment to the primitive generator
  typedef struct packed {
    logic                                                   bc0_tag;
    logic [BUNCH_W-1:0]                                     bunch;
    logic [XING_W-1:0]                                      xing;
    logic [NUM_LINKS-1:0]                                   link_flag;
    logic [NUM_LINKS-1:0][STRIPS_PER_LINK-1:0][STRIP_W-1:0] strips;
  } gt_aligned_t;

  // crossing tag that travels with trigger-path results
  typedef struct packed {
    logic               bc0_tag;
    logic [BUNCH_W-1:0] bunch;
    logic [XING_W-1:0]  xing;
  } gt_xing_tag_t;

  // linear tower energies, early output of the primitive generator
  typedef struct packed {
    gt_xing_tag_t                    tag;
    logic [NUM_TOWERS-1:0]           tower_error;
    logic [NUM_TOWERS-1:0][ET_W-1:0] et;
  } gt_tower_et_t;

  // trigger primitives
  typedef struct packed {
    gt_xing_tag_t                     tag;
    logic [NUM_TOWERS-1:0]            tower_error;
    logic [NUM_TOWERS-1:0]            fine_grain;
    logic [NUM_TOWERS-1:0][CET_W-1:0] cet;
  } gt_prim_t;

  // one electron or photon candidate, as sent on lane 2 and in the fragment
  typedef struct packed {
    logic [TOWER_W-1:0]       tower;
    logic                     fine_grain;
    logic                     isolated;
    logic                     error;
    logic [CAND_ENERGY_W-1:0] energy;
  } gt_candidate_t;

  // candidates of one aligned crossing, in tower order, unused positions zero
  typedef struct packed {
    gt_xing_tag_t                       tag;
    logic [CAND_COUNT_W-1:0]            count;
    gt_candidate_t [MAX_CANDIDATES-1:0] cand;
  } gt_candidates_t;

  // transverse-energy sums of one crossing, as sent on lane 2 and kept in the latency buffer
  typedef struct packed {
    logic                 enable;
    logic                 error;
    logic                 saturated_x;
    logic                 saturated_y;
    logic [MET_SUM_W-1:0] ex;
    logic [MET_SUM_W-1:0] ey;
  } gt_met_sums_t;

  typedef struct packed {
    gt_xing_tag_t tag;
    gt_met_sums_t sums;
  } gt_met_t;

  // total energy result
  typedef struct packed {
    gt_xing_tag_t                         tag;
    logic [NUM_QUADRANTS-1:0][QSUM_W-1:0] quadrant;
    logic [TSUM_W-1:0]                    total;
    logic                                 above_min;
    logic                                 above_max;
    logic                                 in_window;
  } gt_sums_t;

  // classes from the trigger pipeline, before halo and deadline
  typedef struct packed {
    gt_xing_tag_t               tag;
    logic [NUM_TOWERS-1:0]      tower_error;
    logic [NUM_TOWERS-1:0][1:0] class_code;
  } gt_classes_t;

  // final selective-readout result, written at the halo deadline
  typedef struct packed {
    gt_xing_tag_t               tag;
    logic [NUM_HALO_PORTS-1:0]  halo_missing;
    logic [NUM_TOWERS-1:0]      tower_error;
    logic [NUM_TOWERS-1:0][1:0] class_code;
    logic [NUM_TOWERS-1:0][1:0] flag;
  } gt_srflags_t;

  // one halo port, edge bits left-aligned by index
  typedef struct packed {
    logic                     valid;
    logic [BUNCH_W-1:0]       stamp;
    logic [HALO_EDGE_MAX-1:0] edge_bits;
  } gt_halo_t;

  // compression segment
  typedef struct packed {
    logic [ET_W-1:0]    start;
    logic [CET_W-1:0]   base;
    logic [SLOPE_W-1:0] slope;
  } gt_segment_t;

  // trigger-path configuration, applied copies from the register block
  typedef struct packed {
    logic [ORBIT_LEN_W-1:0] orbit_len;
    logic [PHASE_W-1:0]     capture_phase;
    logic [BUNCH_W-1:0]     bx_offset;
  } gt_timing_cfg_t;

  typedef struct packed {logic [UNLOCK_COUNT_W-1:0] unlock_count;} gt_lrx_cfg_t;

  typedef struct packed {
    logic [NUM_LINKS-1:0][DELAY_W-1:0] delay;
    logic                              hist_auto_align;
    logic [HIST_ORBITS_W-1:0]          hist_orbits;
    logic [BUNCH_W-1:0]                hist_window_start;
    logic [7:0]                        hist_gap_len;
    logic [HIST_COUNT_W-1:0]           hist_near_empty;
    logic [STRIP_W-1:0]                hist_occupancy_level;
    logic                              hist_mask_enable;
    logic [BUNCH_W-1:0]                hist_mask_start;
    logic [BUNCH_W-1:0]                hist_mask_length;
  } gt_bxa_cfg_t;

  typedef struct packed {
    logic [NUM_STRIPS-1:0][STRIP_INDEX_W-1:0] strip_map;
    logic [NUM_TAPS-1:0][TAP_W-1:0]           taps;
    logic                                     five_tap;
    logic [SHIFT_W-1:0]                       shift;
    logic [RATIO_W-1:0]                       fg_ratio;
    logic [ET_W-1:0]                          fg_min_et;
    gt_segment_t [NUM_SEGMENTS-1:0]           segment;
  } gt_tpg_cfg_t;

  typedef struct packed {
    logic [OFFSET_W-1:0] offset;
    logic [TSUM_W-1:0]   window_min;
    logic [TSUM_W-1:0]   window_max;
  } gt_tet_cfg_t;

  typedef struct packed {
    logic [ET_W-1:0]       seed_thr;
    logic [SHIFT_W-1:0]    shift;
    logic [ISO_FRAC_W-1:0] iso_frac;
  } gt_clu_cfg_t;

  typedef struct packed {
    logic                                  enable;
    logic [ET_W-1:0]                       min_et;
    logic [MET_SHIFT_W-1:0]                shift;
    logic [NUM_TOWERS-1:0][MET_COEF_W-1:0] coef_x;
    logic [NUM_TOWERS-1:0][MET_COEF_W-1:0] coef_y;
  } gt_met_cfg_t;

  typedef struct packed {
    logic [NUM_TOWERS-1:0][ET_W-1:0] low_thr;
    logic [NUM_TOWERS-1:0][ET_W-1:0] high_thr;
    logic [DEADLINE_W-1:0]           halo_deadline;
    logic [NUM_HALO_PORTS-1:0]       halo_enable;
  } gt_srp_cfg_t;


  typedef struct packed {
    logic [SLOT_W:0]         slots;
    logic [L1A_FIFO_PTR_W:0] l1a_fifo;
    logic [BLOCK_PTR_W:0]    block_beats;
  } gt_throttle_level_t;

  typedef struct packed {
    gt_throttle_level_t warn;
    gt_throttle_level_t busy;
    gt_throttle_level_t hyst;
  } gt_throttle_cfg_t;

  // calibration sequencer
  localparam int unsigned CAL_STEPS = 8;
  localparam int unsigned CAL_STEP_W = $clog2(CAL_STEPS);
  localparam int unsigned CAL_STEPS_FIELD_W = 4;
  localparam int unsigned CAL_AMP_W = 12;
  localparam int unsigned CAL_PULSE_W = 8;
  localparam int unsigned CAL_PERIOD_W = 8;
  localparam int unsigned CAL_DELAY_W = 10;
  localparam int unsigned CAL_COUNT_W = 16;
  localparam int unsigned CAL_PASS_W = 16;

  typedef struct packed {
    logic [CAL_AMP_W-1:0]   amplitude;
    logic [CAL_PULSE_W-1:0] count;
    logic [NUM_TOWERS-1:0]  tower_mask;
  } gt_cal_step_cfg_t;

  // calibration settings, applied copies from the register block
  typedef struct packed {
    logic [CAL_STEPS_FIELD_W-1:0]     steps;
    logic                             loop_enable;
    logic [1:0]                       zs_mode;
    logic [CAL_PERIOD_W-1:0]          period;
    logic [BUNCH_W-1:0]               fire_bunch;
    logic [CAL_DELAY_W-1:0]           delay;
    gt_cal_step_cfg_t [CAL_STEPS-1:0] step;
  } gt_cal_cfg_t;

  // what a calibration event carries into its fragment, 23 bits of the calibration word
  typedef struct packed {
    logic [CAL_STEP_W-1:0]  step;
    logic [CAL_PULSE_W-1:0] pulse;
    logic [CAL_AMP_W-1:0]   amplitude;
  } gt_cal_word_t;

  // calibration mark of an event
  typedef struct packed {
    logic         calibration;
    gt_cal_word_t word;
  } gt_cal_mark_t;

  // Calibration crossing from gt_cal to gt_l1b, all from registers. begins marks a crossing that
  // starts in this cycle, and open marks the cycle after the start while no L1A has come.
  typedef struct packed {
    logic         begins;
    logic         open;
    gt_cal_word_t word;
  } gt_cal_crossing_t;

  // outcome of the first L1A of a calibration crossing, one-cycle pulse
  typedef struct packed {
    logic valid;
    logic refused;
  } gt_cal_outcome_t;

  typedef struct packed {
    logic                   armed;
    logic                   running;
    logic                   done;
    logic                   pending;
    logic [CAL_STEP_W-1:0]  step;
    logic [CAL_PULSE_W-1:0] pulse;
    logic [CAL_PASS_W-1:0]  passes;
  } gt_cal_status_t;

  // calibration counter and interrupt pulses
  typedef struct packed {
    logic fired;
    logic read_out;
    logic refused;
    logic missed;
    logic skipped;
    logic done;
  } gt_cal_events_t;

  typedef enum logic [1:0] {
    TIME_OFF          = 2'd0,
    TIME_FLAG         = 2'd1,
    TIME_SUPPRESS     = 2'd2,
    TIME_SUPPRESS_ALT = 2'd3
  } gt_time_mode_e;

  // channel timing settings of one event
  typedef struct packed {
    gt_time_mode_e            mode;
    logic [TIME_WINDOW_W-1:0] window_low;
    logic [TIME_WINDOW_W-1:0] window_high;
    logic [SAMPLE_W-1:0]      pedestal;
    logic [TIME_AMP_W-1:0]    amp_min;
  } gt_time_cfg_t;

  // readout-path configuration
  typedef struct packed {
    logic [LB_INDEX_W-1:0]                        latency;
    logic [1:0]                                   zs_mode;
    logic [SAMPLE_W-1:0]                          zs_normal;
    logic [SAMPLE_W-1:0]                          zs_minimal;
    logic [NUM_LINKS-1:0][CHANNELS_PER_TOWER-1:0] force_mask;
    logic [TIMEOUT_W-1:0]                         timeout;
    logic                                         filter_enable;
    logic [FILTER_SUM_W-1:0]                      filter_min;
    logic [FILTER_SUM_W-1:0]                      filter_max;
    logic [SAMPLE_W-1:0]                          filter_pedestal;
    logic [SAMPLE_W-1:0]                          filter_thr_loss;
    gt_time_cfg_t                                 time_cfg;
    logic [1:0]                                   cal_zs_mode;
  } gt_readout_cfg_t;

  typedef enum logic [2:0] {
    INJECT_NONE = 3'd0,
    INJECT_LB_PRIM = 3'd1,
    INJECT_LB_FLAG = 3'd2,
    INJECT_DERAND = 3'd3,
    INJECT_CONFIG = 3'd4,
    INJECT_LB_CAND = 3'd5
  } gt_inject_target_e;

  typedef struct packed {
    gt_inject_target_e target;
    logic [LINK_W-1:0] link;
    logic [6:0]        bit_a;
    logic [6:0]        bit_b;
    logic [1:0]        word;
  } gt_inject_t;

  // histogram run results
  typedef struct packed {
    logic                                   busy;
    logic                                   done;
    logic                                   applied;
    logic [NUM_LINKS-1:0]                   no_gap;
    logic [NUM_LINKS-1:0]                   out_of_range;
    logic [NUM_LINKS-1:0][HIST_INDEX_W-1:0] phase;
  } gt_hist_status_t;

  // out-of-sync causes, one-cycle pulses
  typedef struct packed {
    logic strobe_missing;
    logic strobe_phase;
    logic bc0_missing;
    logic bc0_early;
  } gt_oos_cause_t;

  // latency-buffer and event counter pulses
  typedef struct packed {
    logic ecc_single;
    logic ecc_double;
    logic stale;
    logic empty_event;
    logic lost_event;
    logic run_merge;
  } gt_l1b_events_t;

  // readout link counter pulses
  typedef struct packed {
    logic crc;
    logic length;
    logic timeout;
    logic missing;
    logic header_mismatch;
    logic stray_word;
    logic derand_single;
    logic derand_double;
    // late channels of a slot closed normally, 0 to 25
    logic [CHANNEL_COUNT_W-1:0] listed;
  } gt_rl_events_t;


  // readout side
  typedef enum logic [1:0] {
    CLOSE_OK      = 2'd0,
    CLOSE_MISSING = 2'd1,
    CLOSE_TIMEOUT = 2'd2,
    CLOSE_ERROR   = 2'd3
  } gt_close_e;

  // slot opened for a normal event, broadcast to every readout input
  typedef struct packed {
    logic [SLOT_W-1:0]          slot;
    logic [EVENT_W-1:0]         event_number;
    logic [BUNCH_W-1:0]         bunch;
    logic [NUM_TOWERS-1:0][1:0] flag;
    logic [1:0]                 zs_mode;
    logic [SAMPLE_W-1:0]        zs_normal;
    logic [SAMPLE_W-1:0]        zs_minimal;
    gt_time_cfg_t               time_cfg;
    logic                       calibration;
  } gt_slot_bcast_t;

  // one link closing a slot
  typedef struct packed {
    logic [SLOT_W-1:0]          slot;
    gt_close_e                  status;
    logic [KEPT_SUM_W-1:0]      kept_sum;
    logic [CHANNEL_COUNT_W-1:0] forced_count;
    logic [CHANNEL_COUNT_W-1:0] other_count;
  } gt_close_t;

  // per-slot result of one link, read by its block builder
  typedef struct packed {
    gt_close_e                     status;
    logic [1:0]                    flag;
    logic [CHANNELS_PER_TOWER-1:0] kept_mask;
    logic [CHANNELS_PER_TOWER-1:0] late_mask;
  } gt_rin_meta_t;

  // derandomizer entry
  typedef struct packed {
    logic [SAMPLES_PER_CHANNEL-1:0][SAMPLE_W-1:0] samples;
    logic                                         forced;
    logic [1:0]                                   spare;
    logic [CHANNEL_W-1:0]                         channel;
  } gt_derand_entry_t;

  // trigger record of an event, decoded from the latency buffer
  typedef struct packed {
    logic                                 prim_single;
    logic                                 prim_bad;
    logic                                 flag_single;
    logic                                 flag_bad;
    logic                                 cand_single;
    logic                                 cand_bad;
    gt_met_sums_t                         met;
    logic [CAND_COUNT_W-1:0]              cand_count;
    gt_candidate_t [MAX_CANDIDATES-1:0]   cand;
    logic [NUM_TOWERS-1:0][CET_W-1:0]     cet;
    logic [NUM_TOWERS-1:0]                fine_grain;
    logic [NUM_TOWERS-1:0]                tower_error;
    logic                                 in_window;
    logic                                 above_max;
    logic                                 above_min;
    logic                                 bc0_tag;
    logic [BUNCH_W-1:0]                   bunch;
    logic [TSUM_W-1:0]                    total;
    logic [NUM_QUADRANTS-1:0][QSUM_W-1:0] quadrant;
    logic [NUM_TOWERS-1:0][1:0]           flag;
    logic [NUM_TOWERS-1:0][1:0]           class_code;
    logic [NUM_HALO_PORTS-1:0]            halo_missing;
  } gt_trigger_record_t;

  // one fragment to send, in output order
  typedef struct packed {
    logic               renumbered;
    gt_event_type_e     event_type;
    logic [EVENT_W-1:0] event_number;
    logic [BUNCH_W-1:0] bunch;
    logic [ORBIT_W-1:0] orbit;
    logic [SLOT_W-1:0]  slot;
    gt_cal_mark_t       cal;
    gt_trigger_record_t record;
  } gt_frag_desc_t;


  // local-DAQ selection, one bit per kind of fragment
  typedef struct packed {
    logic normal;
    logic calibration;
    logic empty;
    logic rejected;
    logic lost;
    logic flushed;
  } gt_ldq_select_t;

  // local-DAQ settings from the register block, in force from the cycle after a write
  typedef struct packed {
    logic                      enable;
    gt_ldq_select_t            select;
    logic [LDQ_PRESCALE_W-1:0] prescale;
  } gt_ldq_cfg_t;

  // readout energy decision of one normal event
  typedef struct packed {
    logic                    reject;
    logic                    incomplete;
    logic                    filter_enable;
    logic                    above_min;
    logic                    above_max;
    logic                    in_window;
    logic [FILTER_SUM_W-1:0] energy;
    logic [15:0]             forced_count;
    logic [15:0]             other_count;
  } gt_decision_t;

endpackage
