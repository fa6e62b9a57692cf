package gt_clu_pkg;

  import gt_pkg::*;

  // sums of the 3 x 3 and of the 2 x 2 cores
  localparam int unsigned PAIR_W = ET_W + 1;
  localparam int unsigned ROW_SUM_W = ET_W + 2;
  localparam int unsigned CORE_W = ET_W + 2;
  localparam int unsigned NUM_PAIRS = NUM_COLS - 1;
  localparam int unsigned NUM_CORE_ROWS = NUM_ROWS - 1;

  // isolation, (256 - fraction) x E against 256 x core
  localparam int unsigned ISO_SCALE_W = ISO_FRAC_W + 1;
  localparam int unsigned ISO_PRODUCT_W = ISO_SCALE_W + CLUSTER_SUM_W;
  localparam int unsigned ISO_CORE_SHIFT = ISO_FRAC_W;

  // seed counts
  localparam int unsigned ROW_COUNT_W = $clog2(NUM_COLS + 1);
  localparam int unsigned SEED_COUNT_W = $clog2(NUM_TOWERS + 1);

  // neighbours before a tower in tower order: north-west, north, north-east and west
  localparam int unsigned NUM_BEFORE = 4;

  function automatic int before_row(int unsigned direction);
    return (direction < 3) ? -1 : 0;
  endfunction

  function automatic int before_col(int unsigned direction);
    return (direction < 3) ? int'(direction) - 1 : -1;
  endfunction

  // tower at an offset from tower t, or -1 outside the tile
  function automatic int tower_at(int unsigned t, int row_step, int col_step);
    int row;
    int col;
    row = int'(t / NUM_COLS) + row_step;
    col = int'(t % NUM_COLS) + col_step;
    if (row < 0 || row >= int'(NUM_ROWS) || col < 0 || col >= int'(NUM_COLS)) begin
      return -1;
    end
    return row * int'(NUM_COLS) + col;
  endfunction

  // the in-tile 3 x 3 around tower t
  function automatic logic [NUM_TOWERS-1:0] block_mask(int unsigned t);
    logic [NUM_TOWERS-1:0] mask;
    mask = '0;
    for (int row_step = -1; row_step <= 1; row_step++) begin
      for (int col_step = -1; col_step <= 1; col_step++) begin
        if (tower_at(t, row_step, col_step) >= 0) begin
          mask[tower_at(t, row_step, col_step)] = 1'b1;
        end
      end
    end
    return mask;
  endfunction

  // Interior towers, rows 1 and 2 and columns 1 to 6. Only these can be
  // isolated, so only these have a core.
  localparam int unsigned NUM_INTERIOR = (NUM_ROWS - 2) * (NUM_COLS - 2);

  function automatic bit interior(int unsigned t);
    return t / NUM_COLS > 0 && t / NUM_COLS < NUM_ROWS - 1 && t % NUM_COLS > 0
        && t % NUM_COLS < NUM_COLS - 1;
  endfunction

  function automatic int unsigned interior_tower(int unsigned index);
    return (index / (NUM_COLS - 2) + 1) * NUM_COLS + index % (NUM_COLS - 2) + 1;
  endfunction

  // The four 2 x 2 sums around an interior tower, named by the row and
  // column of their north-west tower: 0 (r-1, c-1), 1 (r-1, c), 2 (r, c-1), 3 (r, c).
  localparam int unsigned NUM_QUADS = 4;

  function automatic int unsigned quad_row(int unsigned t, int unsigned quad);
    return t / NUM_COLS - 1 + quad / 2;
  endfunction

  function automatic int unsigned quad_col(int unsigned t, int unsigned quad);
    return t % NUM_COLS - 1 + quad % 2;
  endfunction

  // the largest of four sums, from six compares
  function automatic logic [CORE_W-1:0] largest_quad(logic [NUM_QUADS-1:0][CORE_W-1:0] quad);
    logic [NUM_QUADS-1:0][NUM_QUADS-1:0] above;
    logic                                pick;
    logic [   CORE_W-1:0]                largest;
    above   = '0;
    largest = '0;
    for (int unsigned a = 0; a < NUM_QUADS; a++) begin
      for (int unsigned b = 0; b < a; b++) begin
        above[a][b] = quad[a] > quad[b];
      end
    end
    for (int unsigned a = 0; a < NUM_QUADS; a++) begin
      pick = 1'b1;
      for (int unsigned b = 0; b < NUM_QUADS; b++) begin
        if (b < a) begin
          pick &= above[a][b];
        end else if (b > a) begin
          pick &= !above[b][a];
        end
      end
      largest |= pick ? quad[a] : '0;
    end
    return largest;
  endfunction

  // a candidate before its fine-grain bit joins
  typedef struct packed {
    logic [TOWER_W-1:0]       tower;
    logic                     isolated;
    logic                     error;
    logic [CAND_ENERGY_W-1:0] energy;
  } gt_clu_word_t;

  // three-input add as a carry-save step and one carry chain
  function automatic logic [CLUSTER_SUM_W-1:0] sum3(
      logic [CLUSTER_SUM_W-1:0] a, logic [CLUSTER_SUM_W-1:0] b, logic [CLUSTER_SUM_W-1:0] c);
    logic [CLUSTER_SUM_W-1:0] partial;
    logic [CLUSTER_SUM_W-1:0] carry;
    partial = a ^ b ^ c;
    carry   = ((a & b) | (a & c) | (b & c)) << 1;
    return partial + carry;
  endfunction

endpackage
