module gt_top_cal_cov
  import gt_pkg::*;
  import gt_regs_pkg::*;
// verilator lint_off UNUSEDSIGNAL
// a cover module reads only the fields that its points watch
// verilator lint_off PROCASSINIT
// the flops of the reset points start at zero, so that no random start value counts as a hit
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [     FC_W-1:0] fc_cmd_i,
    input logic                 fc_strobe_i,
    input logic                 psel,
    input logic                 penable,
    input logic                 pwrite,
    input logic [         15:0] paddr,
    input logic [         31:0] pwdata,
    input logic [          3:0] pstrb,
    input logic                 pready,
    input logic                 pslverr,
    input logic                 tp_valid_o,
    input logic [CAL_AMP_W-1:0] tp_amplitude_o,
    input logic [         31:0] tp_tower_mask_o
);

  // The points follow the sequencer from the ports alone: register writes, applied at the cycle
  // after a BC0 strobe, the fast commands and the test-pulse port.

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam logic [15:0] CAL_FIRST_ADDR = CAL_CFG_ADDR;
  localparam logic [15:0] CAL_LAST_ADDR = CAL_MASK_ADDR + 16'(4 * (CAL_MASK_COUNT - 1));

  // register writes
  logic        write_done;
  logic [31:0] byte_mask;
  logic        cmd_write;
  logic        cal_start;
  logic        cal_stop;
  logic        cal_word_write;
  logic [ 2:0] step_index;

  assign write_done = psel && penable && pready && pwrite && !pslverr;
  assign byte_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  assign cmd_write = write_done && paddr == CMD_ADDR;
  assign cal_start = cmd_write && pwdata[CMD_CAL_START_LSB] && !pwdata[CMD_CAL_STOP_LSB];
  assign cal_stop = cmd_write && pwdata[CMD_CAL_STOP_LSB];
  assign cal_word_write = write_done && paddr >= CAL_FIRST_ADDR && paddr <= CAL_LAST_ADDR;
  assign step_index = paddr[4:2];

  function automatic logic [31:0] merged(logic [31:0] old, logic [31:0] data, logic [31:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // staging and active copies of the settings that the points use
  logic [31:0] cfg_stage_q, cfg_active_q;
  logic [31:0] fire_stage_q, fire_active_q;
  logic [31:0] orbit_stage_q, orbit_active_q;
  logic [31:0] latency_q;
  logic [31:0] hist_mask_stage_q, hist_mask_active_q;
  logic [31:0] step_stage_q    [CAL_STEP_COUNT];
  logic [31:0] step_active_q   [CAL_STEP_COUNT];
  logic [15:0] inject_target_q;
  logic        apply_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_stage_q        <= CAL_CFG_RESET;
      cfg_active_q       <= CAL_CFG_RESET;
      fire_stage_q       <= CAL_FIRE_RESET;
      fire_active_q      <= CAL_FIRE_RESET;
      orbit_stage_q      <= ORBIT_LEN_RESET;
      orbit_active_q     <= ORBIT_LEN_RESET;
      latency_q          <= L1B_LATENCY_RESET;
      hist_mask_stage_q  <= HIST_MASK_RESET;
      hist_mask_active_q <= HIST_MASK_RESET;
      inject_target_q    <= '0;
      apply_q            <= 1'b0;
      for (int step = 0; step < CAL_STEP_COUNT; step++) begin
        step_stage_q[step]  <= CAL_STEP_RESET;
        step_active_q[step] <= CAL_STEP_RESET;
      end
    end else begin
      apply_q <= fc_strobe_i && fc_cmd_i[FC_BC0];

      // the apply loads the values staged before its cycle
      if (apply_q) begin
        cfg_active_q       <= cfg_stage_q;
        fire_active_q      <= fire_stage_q;
        orbit_active_q     <= orbit_stage_q;
        hist_mask_active_q <= hist_mask_stage_q;
        step_active_q      <= step_stage_q;
      end

      if (write_done) begin
        if (paddr == CAL_CFG_ADDR) cfg_stage_q <= merged(cfg_stage_q, pwdata, byte_mask);
        if (paddr == CAL_FIRE_ADDR) fire_stage_q <= merged(fire_stage_q, pwdata, byte_mask);
        if (paddr == ORBIT_LEN_ADDR) orbit_stage_q <= merged(orbit_stage_q, pwdata, byte_mask);
        if (paddr == L1B_LATENCY_ADDR) latency_q <= merged(latency_q, pwdata, byte_mask);
        if (paddr == HIST_MASK_ADDR)
          hist_mask_stage_q <= merged(hist_mask_stage_q, pwdata, byte_mask);
        if (paddr == INJECT_ADDR_ADDR) inject_target_q <= pwdata[15:0];
        if (paddr >= CAL_STEP_ADDR && paddr < CAL_MASK_ADDR) begin
          step_stage_q[step_index] <= merged(step_stage_q[step_index], pwdata, byte_mask);
        end
      end
    end
  end

  // active fields
  logic [CAL_DELAY_W-1:0] delay_active;
  logic [           11:0] fire_bunch_active;
  logic [           12:0] orbit_length;
  logic [            3:0] steps_active;
  logic [CAL_PULSE_W-1:0] count_active;
  logic                   hist_mask_enable;
  logic                   period_one;

  assign delay_active = fire_active_q[CAL_FIRE_DELAY_LSB+:CAL_FIRE_DELAY_W] == '0 ? CAL_DELAY_W'(1)
      : fire_active_q[CAL_FIRE_DELAY_LSB+:CAL_FIRE_DELAY_W];
  assign fire_bunch_active = fire_active_q[CAL_FIRE_FIRE_BUNCH_LSB+:CAL_FIRE_FIRE_BUNCH_W];
  assign orbit_length = orbit_active_q[12:0] < 13'(ORBIT_LEN_MIN) ? 13'(ORBIT_LEN_MIN)
      : orbit_active_q[12:0] > 13'(ORBIT_LEN_MAX) ? 13'(ORBIT_LEN_MAX) : orbit_active_q[12:0];
  assign steps_active = cfg_active_q[CAL_CFG_STEPS_LSB+:CAL_CFG_STEPS_W];
  assign period_one = cfg_active_q[CAL_CFG_PERIOD_LSB+:CAL_CFG_PERIOD_W] <= CAL_CFG_PERIOD_W'(1);
  assign count_active = step_active_q[step_index][CAL_STEP_COUNT_LSB+:CAL_STEP_COUNT_W];
  assign hist_mask_enable = hist_mask_active_q[HIST_MASK_ENABLE_LSB];

  // crossings, bunch count and the firing in flight
  logic [           15:0] xing_q;
  logic [           12:0] bunch_q;
  logic                   started_q;
  logic                   armed_q;
  logic                   hist_started_q;
  logic                   pending_q;
  logic [           15:0] fire_xing_q;
  logic [CAL_DELAY_W-1:0] fire_delay_q;
  logic                   bc0_since_fire_q;
  logic                   written_since_fire_q;
  logic                   cal_crossing_q;
  logic [           15:0] next_xing;
  logic [           12:0] next_bunch;
  logic                   cal_crossing;

  assign next_xing = started_q ? xing_q + 16'd1 : 16'd0;
  assign next_bunch = fc_cmd_i[FC_BC0] || !started_q || bunch_q + 13'd1 >= orbit_length ? '0
      : bunch_q + 13'd1;
  assign cal_crossing = fc_strobe_i && pending_q && next_xing - fire_xing_q == 16'(fire_delay_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xing_q               <= '0;
      bunch_q              <= '0;
      started_q            <= 1'b0;
      armed_q              <= 1'b0;
      hist_started_q       <= 1'b0;
      pending_q            <= 1'b0;
      fire_xing_q          <= '0;
      fire_delay_q         <= '0;
      bc0_since_fire_q     <= 1'b0;
      written_since_fire_q <= 1'b0;
      cal_crossing_q       <= 1'b0;
    end else begin
      if (fc_strobe_i) begin
        started_q      <= 1'b1;
        xing_q         <= next_xing;
        bunch_q        <= next_bunch;
        cal_crossing_q <= cal_crossing;
        if (fc_cmd_i[FC_BC0]) bc0_since_fire_q <= 1'b1;
        if (cal_crossing) pending_q <= 1'b0;
      end
      if (cal_start) armed_q <= 1'b1;
      if (cal_stop) armed_q <= 1'b0;
      if (cmd_write && pwdata[CMD_HIST_START_LSB]) hist_started_q <= 1'b1;
      if (cal_word_write) written_since_fire_q <= 1'b1;
      if (tp_valid_o) begin
        pending_q            <= 1'b1;
        fire_xing_q          <= xing_q;
        fire_delay_q         <= delay_active;
        bc0_since_fire_q     <= 1'b0;
        written_since_fire_q <= 1'b0;
      end
    end
  end

  // A reset clears armed_q at once, so the state before it is kept in flops without reset.
  logic [2:0] since_release_q = '0;
  logic       armed_before_reset_q = 1'b0;
  logic       reset_in_sequence_q = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) since_release_q <= '0;
    else if (since_release_q != '1) since_release_q <= since_release_q + 3'd1;
    if (rst_n) armed_before_reset_q <= armed_q;
    if (!rst_n && armed_before_reset_q) reset_in_sequence_q <= 1'b1;
    else if (rst_n && since_release_q == '1) reset_in_sequence_q <= 1'b0;
  end

  // calibration crossings
  c_cal_read_across_bc0 :
  cover property (cal_crossing && fc_cmd_i[FC_L1A] && (bc0_since_fire_q || fc_cmd_i[FC_BC0]));
  c_cal_delay_past_max_latency :
  cover property (cal_crossing && fc_cmd_i[FC_L1A] && fire_delay_q > 10'd960
                  && latency_q[9:0] == 10'd960);
  c_cal_fire_in_cal_crossing :
  cover property (tp_valid_o && cal_crossing_q);
  c_cal_missed :
  cover property (cal_crossing && !fc_cmd_i[FC_L1A]);

  // firings skipped
  c_cal_fire_bunch_past_orbit :
  cover property (armed_q && fc_strobe_i && fc_cmd_i[FC_BC0] && 13'(fire_bunch_active) >= orbit_length);
  // with PERIOD 1 every orbit is a firing orbit, so the firing bunch is a firing due
  c_cal_fire_due_while_pending :
  cover property (armed_q && period_one && pending_q && !cal_crossing && fc_strobe_i
                  && next_bunch == 13'(fire_bunch_active));

  // settings changed while a sequence runs
  c_cal_settings_between_fire_and_read :
  cover property (apply_q && pending_q && written_since_fire_q);
  c_cal_steps_lowered :
  cover property (armed_q && write_done && paddr == CAL_CFG_ADDR
                  && pwdata[CAL_CFG_STEPS_LSB+:CAL_CFG_STEPS_W] < steps_active);
  c_cal_count_lowered :
  cover property (armed_q && write_done && paddr >= CAL_STEP_ADDR && paddr < CAL_MASK_ADDR
                  && pwdata[CAL_STEP_COUNT_LSB+:CAL_STEP_COUNT_W] < count_active);
  c_cal_stop_while_pending :
  cover property (cal_stop && pending_q);
  c_cal_parity_upset :
  cover property (write_done && paddr == INJECT_ADDR && pwdata[INJECT_TARGET_LSB+:INJECT_TARGET_W] == 3'd4
                  && (inject_target_q & ~ACTIVE_OFFSET) >= CAL_FIRST_ADDR
                  && (inject_target_q & ~ACTIVE_OFFSET) <= CAL_LAST_ADDR);

  // reset
  c_cal_reset_mid_sequence :
  cover property (reset_in_sequence_q);
  c_cal_start_after_reset :
  cover property (reset_in_sequence_q && psel && !penable && pwrite && paddr == CMD_ADDR
                  && pwdata[CMD_CAL_START_LSB] && since_release_q <= 3'd3);

  // histogram runs with test pulses
  c_hist_pulse_masked :
  cover property (hist_started_q && tp_valid_o && hist_mask_enable);
  c_hist_pulse_unmasked :
  cover property (hist_started_q && tp_valid_o && !hist_mask_enable);

endmodule

bind gt_top gt_top_cal_cov u_gt_top_cal_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .fc_cmd_i       (fc_cmd_i),
    .fc_strobe_i    (fc_strobe_i),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .paddr          (paddr),
    .pwdata         (pwdata),
    .pstrb          (pstrb),
    .pready         (pready),
    .pslverr        (pslverr),
    .tp_valid_o     (tp_valid_o),
    .tp_amplitude_o (tp_amplitude_o),
    .tp_tower_mask_o(tp_tower_mask_o)
);
