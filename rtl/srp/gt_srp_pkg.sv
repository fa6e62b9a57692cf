package gt_srp_pkg;

  import gt_pkg::*;

  localparam int unsigned HALO_INDEX_W = $clog2(HALO_RING_DEPTH);
  localparam int unsigned XING_RING_DEPTH = 16;
  localparam int unsigned XING_INDEX_W = $clog2(XING_RING_DEPTH);

  // cycle stamp of a sent crossing, wide enough for the longest deadline
  localparam int unsigned SENT_TIME_W = 8;

  // extended grid, one row and one column of halo positions on each side
  localparam int unsigned GRID_ROWS = NUM_ROWS + 2;
  localparam int unsigned GRID_COLS = NUM_COLS + 2;

  // Reference taken from the newest out word, which places an incoming stamp
  // at the crossing count nearest to it. A stamp at or above upper names the
  // previous orbit and one below lower the next.
  typedef struct packed {
    logic [HALO_INDEX_W-1:0] offset;     // crossing count minus bunch
    logic [HALO_INDEX_W-1:0] orbit_mod;  // orbit length
    logic [BUNCH_W:0]        upper;
    logic [BUNCH_W-1:0]      lower;
  } gt_srp_halo_ref_t;

  function automatic int unsigned halo_edge_width(gt_halo_dir_e dir);
    case (dir)
      HALO_N, HALO_S: return HALO_EDGE_NS;
      HALO_E, HALO_W: return HALO_EDGE_EW;
      default: return 1;
    endcase
  endfunction

  // grid row and column of in bit k of a port, row 0 and column 0 lie outside the tile
  function automatic int unsigned halo_grid_row(gt_halo_dir_e dir, int unsigned k);
    case (dir)
      HALO_N, HALO_NE, HALO_NW: return 0;
      HALO_S, HALO_SE, HALO_SW: return GRID_ROWS - 1;
      default: return k + 1;
    endcase
  endfunction

  function automatic int unsigned halo_grid_col(gt_halo_dir_e dir, int unsigned k);
    case (dir)
      HALO_W, HALO_NW, HALO_SW: return 0;
      HALO_E, HALO_NE, HALO_SE: return GRID_COLS - 1;
      default: return k + 1;
    endcase
  endfunction

  // tower whose high-interest bit goes out as bit k of a port
  function automatic int unsigned halo_out_tower(gt_halo_dir_e dir, int unsigned k);
    case (dir)
      HALO_N:  return k;
      HALO_NE: return NUM_COLS - 1;
      HALO_E:  return k * NUM_COLS + NUM_COLS - 1;
      HALO_SE: return NUM_TOWERS - 1;
      HALO_S:  return (NUM_ROWS - 1) * NUM_COLS + k;
      HALO_SW: return (NUM_ROWS - 1) * NUM_COLS;
      HALO_W:  return k * NUM_COLS;
      default: return 0;
    endcase
  endfunction

endpackage
