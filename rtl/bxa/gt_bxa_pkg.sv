package gt_bxa_pkg;

  import gt_pkg::*;

  localparam int unsigned RingIndexW = $clog2(RING_DEPTH);
  localparam int unsigned RingFillW = RingIndexW + 1;
  localparam int unsigned HistWordW = NUM_LINKS * HIST_COUNT_W;

  // A run lasts at most 255 orbits and ends at the first capture past its
  // last pass, so a pass number, -1 to 255, needs only the low bits of the
  // orbit count.
  localparam int unsigned HistPassW = HIST_ORBITS_W + 1;

  // one captured record as kept in the delay ring
  typedef struct packed {
    logic                                    bad;
    logic [BUNCH_W-1:0]                      bunch;
    logic [STRIPS_PER_LINK-1:0][STRIP_W-1:0] strips;
  } gt_bxa_entry_t;

  localparam gt_bxa_entry_t UnlockedEntry = '{bad: 1'b1, default: '0};

  // updated histogram position, streamed to the gap detectors in window order
  typedef struct packed {
    logic                                   last_pass;
    logic [HIST_INDEX_W-1:0]                index;
    logic [NUM_LINKS-1:0][HIST_COUNT_W-1:0] counts;
  } gt_bxa_step_t;

  function automatic logic [ORBIT_LEN_W-1:0] applied_orbit_len(logic [ORBIT_LEN_W-1:0] value);
    if (value < ORBIT_LEN_W'(ORBIT_LEN_MIN)) begin
      return ORBIT_LEN_W'(ORBIT_LEN_MIN);
    end
    if (value > ORBIT_LEN_W'(ORBIT_LEN_MAX)) begin
      return ORBIT_LEN_W'(ORBIT_LEN_MAX);
    end
    return value;
  endfunction

endpackage
