module gt_csr_chk
  import gt_pkg::*;
  import gt_regs_pkg::*;
  import gt_csr_pkg::*;
(
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              psel,
    input logic                                              penable,
    input logic                                              pwrite,
    input logic          [           ADDR_W-1:0]             paddr,
    input logic          [           DATA_W-1:0]             prdata,
    input logic                                              pready,
    input logic                                              pslverr,
    input logic                                              irq_o,
    input gt_csr_write_t                                     write,
    input logic                                              bc0_apply,
    input logic                                              hold,
    input logic                                              apply,
    input logic                                              bxa_apply,
    input logic                                              delay_apply,
    input logic          [ LINK_DELAY_COUNT-1:0][DATA_W-1:0] delay,
    input logic          [     SHADOW_WORDS-1:0]             inject_hit,
    input logic          [     SHADOW_WORDS-1:0][DATA_W-1:0] staging,
    input logic          [     SHADOW_WORDS-1:0][DATA_W-1:0] applied,
    input logic          [     SHADOW_WORDS-1:0][DATA_W-1:0] active,
    input logic          [     SHADOW_WORDS-1:0]             active_parity,
    input logic          [     SHADOW_WORDS-1:0][DATA_W-1:0] config_word,
    input logic                                              repair,
    input logic          [   SHADOW_INDEX_W-1:0]             repair_index,
    input logic          [   SHADOW_INDEX_W-1:0]             scrub_index,
    input logic                                              cal_start,
    input logic                                              cal_stop,
    input logic                                              cal_done,
    input logic          [IRQ_MASK_ENABLE_W-1:0]             irq_status,
    input gt_ldq_cfg_t                                       ldq_cfg,
    input logic                                              ldq_cfg_write,
    input logic          [       LDQ_FILL_W-1:0]             ldq_fill,
    input logic                                              ldq_copied,
    input logic                                              ldq_dropped,
    input logic                                              counter_clear,
    input logic                                              ldq_copied_q,
    input logic                                              ldq_dropped_q,
    input logic          [      LDQ_COUNT_W-1:0]             ldq_copied_count,
    input logic          [      LDQ_COUNT_W-1:0]             ldq_dropped_count,
    input logic          [       LDQ_FILL_W-1:0]             ldq_fill_q,
    input logic          [       LDQ_FILL_W-1:0]             ldq_high_water
);

  logic                             spy_window;
  logic                             spy_read;
  logic                             repair_check_q;
  logic        [SHADOW_INDEX_W-1:0] repair_index_q;
  logic        [        DATA_W-1:0] repair_expected_q;
  logic                             write_valid;
  logic        [  SHADOW_WORDS-1:0] write_apply;
  logic                             ldq_write;
  logic                             rst_n_q;
  logic                             ldq_write_q;
  gt_ldq_cfg_t                      ldq_written_q;
  gt_ldq_cfg_t                      ldq_cfg_q;
  gt_ldq_cfg_t                      ldq_cfg_reset;
  logic                             ldq_status_write_q;
  logic        [    LDQ_FILL_W-1:0] ldq_fill_past_q;
  logic        [    LDQ_FILL_W-1:0] ldq_high_water_past_q;
  logic                             counter_clear_q;
  logic                             ldq_copied_past_q;
  logic                             ldq_dropped_past_q;
  logic                             ldq_copied_counted_q;
  logic                             ldq_dropped_counted_q;
  logic        [   LDQ_COUNT_W-1:0] ldq_copied_count_q;
  logic        [   LDQ_COUNT_W-1:0] ldq_dropped_count_q;
  logic        [    LDQ_FILL_W-1:0] high_water_expected;
  logic        [   LDQ_COUNT_W-1:0] copied_expected;
  logic        [   LDQ_COUNT_W-1:0] dropped_expected;

  function automatic gt_ldq_cfg_t ldq_cfg_of(logic [DATA_W-1:0] word);
    gt_ldq_cfg_t value;
    value.enable = word[LDQ_CFG_ENABLE_LSB];
    value.select.normal = word[LDQ_CFG_SEL_NORMAL_LSB];
    value.select.calibration = word[LDQ_CFG_SEL_CAL_LSB];
    value.select.empty = word[LDQ_CFG_SEL_EMPTY_LSB];
    value.select.rejected = word[LDQ_CFG_SEL_REJECTED_LSB];
    value.select.lost = word[LDQ_CFG_SEL_LOST_LSB];
    value.select.flushed = word[LDQ_CFG_SEL_FLUSHED_LSB];
    value.prescale = word[LDQ_CFG_PRESCALE_LSB+:LDQ_CFG_PRESCALE_W];
    return value;
  endfunction

  // the first edge can come at time zero, before the inputs are driven
  bit started_q;
  always_ff @(posedge clk) started_q <= 1'b1;

  assign spy_window = paddr >= SPY_DATA_ADDR
      && paddr < SPY_DATA_ADDR + ADDR_W'(SPY_DATA_COUNT * SPY_DATA_STRIDE);

  // APB port
  ready_in_reset_a :
  assert property (@(posedge clk) started_q && !rst_n |-> !pready)
  else $error("pready high in reset");

  ready_in_access_a :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("pready outside an access phase");

  error_with_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready)
  else $error("pslverr without pready");

  // Every access waits one cycle for its address decode and a spy window read
  // a second one for the macro. An access whose setup phase fell in reset
  // takes one more wait state.
  assign spy_read = !pwrite && spy_window && paddr[1:0] == 2'b00;

  decode_wait_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n, 2
  ) && $past(
      psel && !penable
  ) && psel && penable && !spy_read |-> !pready ##1 pready)
  else $error("access without exactly one wait state");

  spy_wait_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n, 2
  ) && $past(
      psel && !penable
  ) && psel && penable && spy_read |-> !pready ##1 !pready ##1 pready)
  else $error("spy window read without exactly two wait states");

  longest_access_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (psel && penable && !pready) [* 3] |=> pready)
  else $error("access longer than three wait states");

  read_data_known_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && pready && !pwrite |-> !$isunknown(
      {prdata, pslverr}
  ))
  else $error("read data unknown");

  outputs_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> !$isunknown({pready, irq_o}));

  write_in_transfer_a :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> pready && pwrite && !pslverr)
  else $error("register write outside a completing write transfer");

  // words applied by their own write
  assign write_valid = write.valid;
  for (genvar word = 0; word < SHADOW_WORDS; word++) begin : g_write_apply
    assign write_apply[word] = SHADOW_APPLY_WRITE[word] && write.valid
        && write.addr == SHADOW_ADDR[word];
  end

  always_ff @(posedge clk) begin
    repair_check_q    <= repair && !apply && !delay_apply && !inject_hit[repair_index]
        && !write_apply[repair_index];
    repair_index_q <= repair_index;
    repair_expected_q <= applied[repair_index];
  end

  repair_from_applied_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      repair_check_q |-> active[repair_index_q] == repair_expected_q)
  else $error("repair did not reload the last applied copy");

  // shadow hold
  held_bc0_a :
  assert property (@(posedge clk) disable iff (!rst_n) apply |-> bc0_apply && !hold)
  else $error("apply without a BC0 or while held");

  bxa_apply_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> bxa_apply == $past(apply))
  else $error("alignment apply strobe not a cycle after the apply");

  for (genvar word = 0; word < SHADOW_WORDS; word++) begin : g_word
    localparam bit IsDelay = word >= LINK_DELAY_SHADOW
        && word < LINK_DELAY_SHADOW + LINK_DELAY_COUNT * LINK_DELAY_SHADOW_STEP;

    logic active_bad;
    logic late_delay;

    // shadow copies, the delays of a late auto-align result taken from the result
    assign late_delay = IsDelay && delay_apply;

    apply_loads_active_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        apply && !late_delay && !inject_hit[word] && !write_apply[word]
        |=> active[word] == $past(
        staging[word]
    ) && applied[word] == $past(
        staging[word]
    ))
    else $error("word %0d: active copy differs from staging after the apply", word);

    if (IsDelay) begin : g_delay
      localparam int unsigned DelayIndex = (word - LINK_DELAY_SHADOW) / LINK_DELAY_SHADOW_STEP;

      late_delay_loads_active_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          delay_apply && !inject_hit[word]
          |=> active[word] == $past(
          delay[DelayIndex] & SHADOW_MASK[word]
      ) && applied[word] == active[word])
      else $error("word %0d: late auto-align delays not applied", word);
    end

    held_bc0_keeps_word_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        bc0_apply && hold && !late_delay && !inject_hit[word] && !write_apply[word]
        && !(repair && repair_index == SHADOW_INDEX_W'(word))
        |=> $stable(
        active[word]
    ) && $stable(
        applied[word]
    ))
    else $error("word %0d changed at a BC0 while the shadow hold was set", word);

    if (SHADOW_APPLY_WRITE[word]) begin : g_apply_write
      write_loads_every_copy_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          write_apply[word] && !inject_hit[word]
          |=> active[word] == staging[word] && applied[word] == staging[word]
          && config_word[word] == staging[word])
      else $error("word %0d: write did not load its active and last applied copies", word);
    end

    // words for the logic never carry an upset active copy
    assign active_bad = ^{active[word], active_parity[word]};

    config_while_bad_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        active_bad |-> config_word[word] == applied[word])
    else $error("word %0d left the unit unapplied with bad parity", word);
  end

  // calibration commands and interrupt
  cal_start_or_stop_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(cal_start && cal_stop))
  else $error("calibration start and stop in one cycle");

  cal_command_in_write_a :
  assert property (@(posedge clk) disable iff (!rst_n) cal_start || cal_stop |-> write_valid)
  else $error("calibration command outside a register write");

  cal_done_raises_irq_a :
  assert property (@(posedge clk) disable iff (!rst_n) cal_done |=> ##1 irq_status[
      IRQ_STATUS_CAL_DONE_LSB])
  else $error("calibration done did not set IRQ_STATUS.CAL_DONE");

  // Local-DAQ settings. Past values are kept in registers rather than taken
  // with $past, which the coverage simulator samples after the edge here.
  assign ldq_write = write.valid && write.addr == LDQ_CFG_ADDR;

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
    ldq_write_q <= ldq_write;
    ldq_written_q <= ldq_cfg_of(
        masked_write(staging[LDQ_CFG_SHADOW], write.data, write.mask, LDQ_CFG_MASK)
    );
    ldq_cfg_q <= ldq_cfg;
  end

  assign ldq_cfg_reset = ldq_cfg_of(LDQ_CFG_RESET);

  ldq_cfg_reset_a :
  assert property (@(posedge clk) started_q && !rst_n
      |-> ldq_cfg == ldq_cfg_reset && !ldq_cfg_write)
  else $error("local-DAQ settings not at their reset value in reset");

  ldq_cfg_written_a :
  assert property (@(posedge clk) disable iff (!rst_n) ldq_write_q |-> ldq_cfg == ldq_written_q)
  else $error("local-DAQ settings differ from the write in the cycle after it");

  ldq_cfg_write_pulse_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> ldq_cfg_write == ldq_write_q)
  else $error("local-DAQ write strobe not exactly in the cycle after a write of LDQ_CFG");

  ldq_cfg_only_by_write_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && !ldq_write_q |-> ldq_cfg == ldq_cfg_q)
  else $error("local-DAQ settings changed without a write");

  // local-DAQ status and counters
  always_ff @(posedge clk) begin
    ldq_status_write_q <= write.valid && write.addr == LDQ_STATUS_ADDR;
    ldq_fill_past_q <= ldq_fill;
    ldq_high_water_past_q <= ldq_high_water;
    counter_clear_q <= counter_clear;
    ldq_copied_past_q <= ldq_copied;
    ldq_dropped_past_q <= ldq_dropped;
    ldq_copied_counted_q <= ldq_copied_q;
    ldq_dropped_counted_q <= ldq_dropped_q;
    ldq_copied_count_q <= ldq_copied_count;
    ldq_dropped_count_q <= ldq_dropped_count;
  end

  always_comb begin
    high_water_expected = ldq_fill_past_q > ldq_high_water_past_q ? ldq_fill_past_q
        : ldq_high_water_past_q;
    copied_expected = ldq_copied_count_q
        + LDQ_COUNT_W'(ldq_copied_counted_q && ldq_copied_count_q != '1);
    dropped_expected = ldq_dropped_count_q
        + LDQ_COUNT_W'(ldq_dropped_counted_q && ldq_dropped_count_q != '1);
    if (counter_clear_q) begin
      copied_expected  = '0;
      dropped_expected = '0;
    end
  end

  ldq_fill_a :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q |-> ldq_fill_q == ldq_fill_past_q)
  else $error("LDQ_STATUS.FILL is not the fill of the cycle before");

  ldq_high_water_clear_a :
  assert property (@(posedge clk) disable iff (!rst_n) ldq_status_write_q |-> ldq_high_water == '0)
  else $error("HIGH_WATER not cleared by a write of LDQ_STATUS");

  ldq_high_water_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && !ldq_status_write_q |-> ldq_high_water == high_water_expected)
  else $error("HIGH_WATER is not the largest fill since the last write");

  ldq_events_registered_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q |-> ldq_copied_q == ldq_copied_past_q && ldq_dropped_q == ldq_dropped_past_q);

  ldq_copied_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q |-> ldq_copied_count == copied_expected)
  else $error("LDQ_COPIED did not count, saturate or clear");

  ldq_dropped_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q |-> ldq_dropped_count == dropped_expected)
  else $error("LDQ_DROPPED did not count, saturate or clear");

  ldq_drop_raises_irq_a :
  assert property (@(posedge clk) disable iff (!rst_n) ldq_dropped |=> ##1 irq_status[
      IRQ_STATUS_LDQ_DROP_LSB])
  else $error("a local-DAQ drop did not set IRQ_STATUS.LDQ_DROP");

  scrub_index_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_index < SHADOW_INDEX_W'(SHADOW_WORDS));

endmodule

bind gt_csr gt_csr_chk u_gt_csr_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .paddr            (paddr),
    .prdata           (prdata),
    .pready           (pready),
    .pslverr          (pslverr),
    .irq_o            (irq_o),
    .write            (apb_regs_write),
    .bc0_apply        (tcd_csr_apply),
    .hold             (shadow_hold),
    .apply            (tcd_shadow_apply),
    .bxa_apply        (csr_bxa_apply),
    .delay_apply      (bxa_csr_delay_write && bxa_shadow_delay_apply),
    .delay            (bxa_shadow_delay),
    .inject_hit       (u_shadow.inject_hit_q),
    .staging          (u_shadow.staging_q),
    .applied          (u_shadow.applied_q),
    .active           (shadow_active),
    .active_parity    (shadow_active_parity),
    .config_word      (shadow_config),
    .repair           (scrub_shadow_repair),
    .repair_index     (scrub_shadow_repair_index),
    .scrub_index      (u_scrub.index_s0_q),
    .cal_start        (csr_cal_start),
    .cal_stop         (csr_cal_stop),
    .cal_done         (cal_csr_events.done),
    .irq_status       (u_status.irq_status_q),
    .ldq_cfg          (csr_ldq_cfg),
    .ldq_cfg_write    (csr_ldq_cfg_write),
    .ldq_fill         (ldq_csr_fill),
    .ldq_copied       (ldq_csr_copied),
    .ldq_dropped      (ldq_csr_dropped),
    .counter_clear    (ctrl_counter_clear),
    .ldq_copied_q     (u_ldq.copied_q),
    .ldq_dropped_q    (u_ldq.dropped_q),
    .ldq_copied_count (u_ldq.copied_count_q),
    .ldq_dropped_count(u_ldq.dropped_count_q),
    .ldq_fill_q       (u_ldq.fill_q),
    .ldq_high_water   (u_ldq.high_water_q)
);
