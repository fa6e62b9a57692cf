package gt_met_pkg;

  import gt_pkg::*;

  // eight shared multipliers per sum, each taking one tower of a group per step
  localparam int unsigned NUM_MULT = 8;
  localparam int unsigned NUM_GROUPS = NUM_TOWERS / NUM_MULT;

  // group tree, three levels of eight products
  localparam int unsigned LEVEL1_W = MET_PRODUCT_W + 1;
  localparam int unsigned LEVEL2_W = MET_PRODUCT_W + 2;
  localparam int unsigned LEVEL3_W = MET_PRODUCT_W + 3;

  // Steps count from the input registers. Group g is multiplied in step
  // g, passes the three tree levels and is added to the crossing sum in
  // step g + 4, and the sums are shifted, clamped and registered in step 8.
  localparam int unsigned STEP_PRODUCT = 0;
  localparam int unsigned STEP_LEVEL1 = STEP_PRODUCT + 1;
  localparam int unsigned STEP_LEVEL2 = STEP_LEVEL1 + 1;
  localparam int unsigned STEP_LEVEL3 = STEP_LEVEL2 + 1;
  localparam int unsigned STEP_SUM = STEP_LEVEL3 + 1;
  localparam int unsigned STEP_OUT = STEP_SUM + NUM_GROUPS + 1;
  localparam int unsigned NUM_STEPS = STEP_OUT + 1;

  function automatic logic [MET_SUM_W-1:0] clamp_value(logic negative);
    return {negative, {(MET_SUM_W - 1) {!negative}}};
  endfunction

endpackage
