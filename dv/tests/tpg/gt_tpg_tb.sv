module gt_tpg_tb
  import gt_pkg::*;
;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [31:0] cycle = '0;

  always #1.302 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  initial #0.1 rst_n = 1'b0;

  // configuration
  logic [NUM_STRIPS-1:0][STRIP_INDEX_W-1:0] cfg_strip_map = '0;
  logic [NUM_TAPS-1:0][TAP_W-1:0] cfg_taps = '0;
  logic cfg_five_tap = 1'b0;
  logic [SHIFT_W-1:0] cfg_shift = '0;
  logic [RATIO_W-1:0] cfg_fg_ratio = '0;
  logic [ET_W-1:0] cfg_fg_min = '0;
  logic [NUM_SEGMENTS-1:0][ET_W-1:0] cfg_seg_start = '0;
  logic [NUM_SEGMENTS-1:0][CET_W-1:0] cfg_seg_base = '0;
  logic [NUM_SEGMENTS-1:0][SLOPE_W-1:0] cfg_seg_slope = '0;

  // aligned crossing
  logic in_valid = 1'b0;
  logic in_bc0_tag = 1'b0;
  logic [BUNCH_W-1:0] in_bunch = '0;
  logic [XING_W-1:0] in_xing = '0;
  logic [NUM_LINKS-1:0] in_link_flag = '0;
  logic [NUM_LINKS-1:0][STRIPS_PER_LINK-1:0][STRIP_W-1:0] in_strips = '0;

  gt_tpg_cfg_t cfg;
  gt_aligned_t aligned;

  always_comb begin
    cfg.strip_map = cfg_strip_map;
    cfg.taps = cfg_taps;
    cfg.five_tap = cfg_five_tap;
    cfg.shift = cfg_shift;
    cfg.fg_ratio = cfg_fg_ratio;
    cfg.fg_min_et = cfg_fg_min;
    for (int j = 0; j < NUM_SEGMENTS; j++) begin
      cfg.segment[j].start = cfg_seg_start[j];
      cfg.segment[j].base  = cfg_seg_base[j];
      cfg.segment[j].slope = cfg_seg_slope[j];
    end
    aligned.bc0_tag = in_bc0_tag;
    aligned.bunch = in_bunch;
    aligned.xing = in_xing;
    aligned.link_flag = in_link_flag;
    aligned.strips = in_strips;
  end

  gt_tower_et_t et;
  logic et_valid;
  gt_prim_t prim;
  logic prim_valid;

  gt_tpg u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr_tpg_cfg    (cfg),
      .bxa_tpg_aligned(aligned),
      .bxa_tpg_valid  (in_valid),
      .tpg_et         (et),
      .tpg_et_valid   (et_valid),
      .tpg_prim       (prim),
      .tpg_prim_valid (prim_valid)
  );

  // outputs by field
  logic et_bc0_tag;
  logic [BUNCH_W-1:0] et_bunch;
  logic [XING_W-1:0] et_xing;
  logic [NUM_TOWERS-1:0] et_tower_error;
  logic [NUM_TOWERS-1:0][ET_W-1:0] et_value;
  logic prim_bc0_tag;
  logic [BUNCH_W-1:0] prim_bunch;
  logic [XING_W-1:0] prim_xing;
  logic [NUM_TOWERS-1:0] prim_tower_error;
  logic [NUM_TOWERS-1:0] prim_fine_grain;
  logic [NUM_TOWERS-1:0][CET_W-1:0] prim_cet;

  assign et_bc0_tag = et.tag.bc0_tag;
  assign et_bunch = et.tag.bunch;
  assign et_xing = et.tag.xing;
  assign et_tower_error = et.tower_error;
  assign et_value = et.et;
  assign prim_bc0_tag = prim.tag.bc0_tag;
  assign prim_bunch = prim.tag.bunch;
  assign prim_xing = prim.tag.xing;
  assign prim_tower_error = prim.tower_error;
  assign prim_fine_grain = prim.fine_grain;
  assign prim_cet = prim.cet;

endmodule
