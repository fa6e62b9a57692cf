module gt_top_met_cov
  import gt_pkg::*;
  import gt_regs_pkg::*;
// verilator lint_off UNUSEDSIGNAL
// a cover module reads only the fields that its points watch
(
    input logic                                clk,
    input logic                                rst_n,
    input logic [                    FC_W-1:0] fc_cmd_i,
    input logic                                fc_strobe_i,
    input logic                                psel,
    input logic                                penable,
    input logic                                pwrite,
    input logic [                        15:0] paddr,
    input logic [                        31:0] pwdata,
    input logic [                         3:0] pstrb,
    input logic                                pready,
    input logic                                pslverr,
    input logic [NUM_TT_LANES*LINK_WORD_W-1:0] tt_data_o,
    input logic [               NUM_LANES-1:0] tt_valid_o
);
  // verilator lint_on UNUSEDSIGNAL

  // The points follow the sums from the ports alone: the register writes, the applies in the cycle
  // after a BC0 strobe, and words 5 and 6 of lane 2.

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam int unsigned SumWordX = 5;
  localparam int unsigned SumWordY = 6;
  localparam int unsigned EnableBit = 31;
  localparam int unsigned ErrorBit = 30;
  localparam int unsigned SaturatedBit = 29;
  localparam logic [15:0] MetCoefLast = MET_COEF_ADDR + 16'(4 * (MET_COEF_COUNT - 1));
  localparam logic [15:0] TapLast = TPG_TAP_ADDR + 16'(4 * (TPG_TAP_COUNT - 1));
  localparam logic [15:0] MapLast = STRIP_MAP_ADDR + 16'(4 * (STRIP_MAP_COUNT - 1));

  // register writes
  logic write_done;
  logic ctrl_write;
  logic hold_written;
  logic coef_write;
  logic met_write;
  logic tpg_write;

  assign write_done = psel && penable && pready && pwrite && !pslverr;
  assign ctrl_write = write_done && paddr == CTRL_ADDR && pstrb[0];
  assign hold_written = pwdata[CTRL_SHADOW_HOLD_LSB];
  assign coef_write = write_done && paddr >= MET_COEF_ADDR && paddr <= MetCoefLast;
  assign met_write = coef_write || (write_done && paddr == MET_CFG_ADDR);
  assign tpg_write = write_done && ((paddr >= TPG_TAP_ADDR && paddr <= TapLast)
      || (paddr >= STRIP_MAP_ADDR && paddr <= MapLast));

  // hold, applies and the words staged under the hold
  logic apply_q;
  logic hold_q;
  logic met_staged_q;
  logic staged_in_hold_q;
  logic coef_in_hold_q;
  logic skipped_after_coef_q;
  logic tpg_in_hold_q;
  logic tpg_skipped_q;
  logic held_apply;
  logic free_apply;

  assign held_apply = apply_q && hold_q;
  assign free_apply = apply_q && !hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_q              <= 1'b0;
      hold_q               <= 1'b0;
      met_staged_q         <= 1'b0;
      staged_in_hold_q     <= 1'b0;
      coef_in_hold_q       <= 1'b0;
      skipped_after_coef_q <= 1'b0;
      tpg_in_hold_q        <= 1'b0;
      tpg_skipped_q        <= 1'b0;
    end else begin
      apply_q <= fc_strobe_i && fc_cmd_i[FC_BC0];

      // the apply uses the hold as it was before a write in its own cycle
      if (free_apply) begin
        met_staged_q     <= 1'b0;
        staged_in_hold_q <= 1'b0;
        tpg_in_hold_q    <= 1'b0;
        tpg_skipped_q    <= 1'b0;
      end
      if (held_apply && coef_in_hold_q) skipped_after_coef_q <= 1'b1;
      if (held_apply && tpg_in_hold_q) tpg_skipped_q <= 1'b1;

      if (ctrl_write) begin
        hold_q <= hold_written;
        if (!hold_written) begin
          coef_in_hold_q       <= 1'b0;
          skipped_after_coef_q <= 1'b0;
        end
      end
      if (met_write) met_staged_q <= 1'b1;
      if ((met_write || tpg_write) && hold_q) staged_in_hold_q <= 1'b1;
      if (coef_write && hold_q) coef_in_hold_q <= 1'b1;
      if (tpg_write && hold_q) tpg_in_hold_q <= 1'b1;
    end
  end

  // words of lane 2
  logic [            2:0] word_q;
  logic [LINK_WORD_W-1:0] lane_word;
  logic                   sum_word;
  logic                   word_x;
  logic                   last_enable_q;
  logic                   enable_seen_q;
  logic [  MET_SUM_W-1:0] sum_value;
  logic                   at_bound;

  assign lane_word = tt_data_o[CAND_LANE*LINK_WORD_W+:LINK_WORD_W];
  assign word_x = tt_valid_o[0] && word_q == 3'(SumWordX);
  assign sum_word = tt_valid_o[0] && (word_q == 3'(SumWordX) || word_q == 3'(SumWordY));
  assign sum_value = lane_word[MET_SUM_W-1:0];
  assign at_bound = sum_value == {1'b0, {(MET_SUM_W - 1) {1'b1}}}
      || sum_value == {1'b1, {(MET_SUM_W - 1) {1'b0}}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q        <= '0;
      last_enable_q <= 1'b0;
      enable_seen_q <= 1'b0;
    end else begin
      word_q <= tt_valid_o[0] ? word_q + 3'd1 : '0;
      if (word_x) begin
        last_enable_q <= lane_word[EnableBit];
        enable_seen_q <= 1'b1;
      end
    end
  end

  // sums on lane 2
  c_met_clamped :
  cover property (sum_word && lane_word[SaturatedBit] && at_bound);
  c_met_saturated_unclamped :
  cover property (sum_word && lane_word[SaturatedBit] && !at_bound);
  c_met_error_bit :
  cover property (sum_word && lane_word[EnableBit] && lane_word[ErrorBit]);
  c_met_negative_sum :
  cover property (sum_word && lane_word[EnableBit] && sum_value[MET_SUM_W-1]);
  c_met_enable_cleared :
  cover property (word_x && enable_seen_q && last_enable_q && !lane_word[EnableBit]);
  c_met_enable_set :
  cover property (word_x && enable_seen_q && !last_enable_q && lane_word[EnableBit]);

  // settings at BC0 and the shadow hold
  c_met_settings_applied :
  cover property (free_apply && met_staged_q);
  c_hold_apply_skipped :
  cover property (held_apply && staged_in_hold_q);
  c_hold_burst_across_bc0 :
  cover property (coef_write && hold_q && skipped_after_coef_q);
  c_hold_released_apply :
  cover property (free_apply && staged_in_hold_q);
  c_hold_taps_released :
  cover property (free_apply && tpg_skipped_q);
  c_hold_cleared_in_apply_cycle :
  cover property (held_apply && ctrl_write && !hold_written);
  c_hold_set_in_apply_cycle :
  cover property (free_apply && ctrl_write && hold_written);

endmodule

bind gt_top gt_top_met_cov u_gt_top_met_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .fc_cmd_i   (fc_cmd_i),
    .fc_strobe_i(fc_strobe_i),
    .psel       (psel),
    .penable    (penable),
    .pwrite     (pwrite),
    .paddr      (paddr),
    .pwdata     (pwdata),
    .pstrb      (pstrb),
    .pready     (pready),
    .pslverr    (pslverr),
    .tt_data_o  (tt_data_o),
    .tt_valid_o (tt_valid_o)
);
