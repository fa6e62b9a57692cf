package gt_met_pkg;

  import gt_pkg::*;

  // eight shared multipliers per sum, each taking one tower of a group per step
  localparam int unsigned NUM_MULT = 8;
  localparam int unsigned NUM_GROUPS = NUM_TOWERS / NUM_MULT;

  // group tree, two levels of eight products, the third level being the
  // three-input add into the crossing sum
  localparam int unsigned LEVEL1_W = MET_PRODUCT_W + 1;
  localparam int unsigned LEVEL2_W = MET_PRODUCT_W + 2;

  // Steps count from the input registers. Group g is multiplied in step
  // g, passes the two tree levels and is added to the crossing sum in step
  // g + 3, and the sums are shifted, clamped and registered in step 7.
  localparam int unsigned STEP_PRODUCT = 0;
  localparam int unsigned STEP_LEVEL1 = STEP_PRODUCT + 1;
  localparam int unsigned STEP_LEVEL2 = STEP_LEVEL1 + 1;
  localparam int unsigned STEP_SUM = STEP_LEVEL2 + 1;
  localparam int unsigned STEP_OUT = STEP_SUM + NUM_GROUPS + 1;
  localparam int unsigned NUM_STEPS = STEP_OUT + 1;

  function automatic logic [MET_SUM_W-1:0] clamp_value(logic negative);
    return {negative, {(MET_SUM_W - 1) {!negative}}};
  endfunction

endpackage
