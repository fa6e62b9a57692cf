module gt_csr_chk
  import gt_regs_pkg::*;
  import gt_csr_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     psel,
    input logic                                     penable,
    input logic                                     pwrite,
    input logic [           ADDR_W-1:0]             paddr,
    input logic [           DATA_W-1:0]             prdata,
    input logic                                     pready,
    input logic                                     pslverr,
    input logic                                     irq_o,
    input logic                                     write_valid,
    input logic                                     apply,
    input logic                                     delay_apply,
    input logic [ LINK_DELAY_COUNT-1:0][DATA_W-1:0] delay,
    input logic [     SHADOW_WORDS-1:0]             inject_hit,
    input logic [     SHADOW_WORDS-1:0][DATA_W-1:0] staging,
    input logic [     SHADOW_WORDS-1:0][DATA_W-1:0] applied,
    input logic [     SHADOW_WORDS-1:0][DATA_W-1:0] active,
    input logic [     SHADOW_WORDS-1:0]             active_parity,
    input logic [     SHADOW_WORDS-1:0][DATA_W-1:0] config_word,
    input logic                                     repair,
    input logic [   SHADOW_INDEX_W-1:0]             repair_index,
    input logic [   SHADOW_INDEX_W-1:0]             scrub_index,
    input logic                                     cal_start,
    input logic                                     cal_stop,
    input logic                                     cal_done,
    input logic [IRQ_MASK_ENABLE_W-1:0]             irq_status
);

  logic                      spy_window;
  logic                      spy_read;
  logic                      repair_check_q;
  logic [SHADOW_INDEX_W-1:0] repair_index_q;
  logic [        DATA_W-1:0] repair_expected_q;

  // the first edge can come at time zero, before the inputs are driven
  bit                        started_q;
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

  always_ff @(posedge clk) begin
    repair_check_q    <= repair && !apply && !delay_apply && !inject_hit[repair_index];
    repair_index_q    <= repair_index;
    repair_expected_q <= applied[repair_index];
  end

  repair_from_applied_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      repair_check_q |-> active[repair_index_q] == repair_expected_q)
  else $error("repair did not reload the last applied copy");

  for (genvar word = 0; word < SHADOW_WORDS; word++) begin : g_word
    localparam bit IsDelay = word >= LINK_DELAY_SHADOW
        && word < LINK_DELAY_SHADOW + LINK_DELAY_COUNT * LINK_DELAY_SHADOW_STEP;

    logic active_bad;
    logic late_delay;

    // shadow copies, the delays of a late auto-align result taken from the result
    assign late_delay = IsDelay && delay_apply;

    apply_loads_active_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        apply && !late_delay && !inject_hit[word]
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

  scrub_index_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_index < SHADOW_INDEX_W'(SHADOW_WORDS));

endmodule

bind gt_csr gt_csr_chk u_gt_csr_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .prdata       (prdata),
    .pready       (pready),
    .pslverr      (pslverr),
    .irq_o        (irq_o),
    .write_valid  (apb_regs_write.valid),
    .apply        (tcd_shadow_apply),
    .delay_apply  (bxa_csr_delay_write && bxa_shadow_delay_apply),
    .delay        (bxa_shadow_delay),
    .inject_hit   (u_shadow.inject_hit_q),
    .staging      (u_shadow.staging_q),
    .applied      (u_shadow.applied_q),
    .active       (shadow_active),
    .active_parity(shadow_active_parity),
    .config_word  (shadow_config),
    .repair       (scrub_shadow_repair),
    .repair_index (scrub_shadow_repair_index),
    .scrub_index  (u_scrub.index_s0_q),
    .cal_start    (csr_cal_start),
    .cal_stop     (csr_cal_stop),
    .cal_done     (cal_csr_events.done),
    .irq_status   (u_status.irq_status_q)
);
