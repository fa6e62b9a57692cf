module gt_csr_ctrl
  import gt_pkg::*;
  import gt_regs_pkg::*;
  import gt_csr_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    // register access
    input  logic          [   ADDR_W-1:0]             apb_ctrl_addr,
    output gt_csr_read_t                              ctrl_apb_read,
    input  gt_csr_write_t                             apb_ctrl_write,
    // plain registers
    output logic          [NUM_PLAIN-1:0][DATA_W-1:0] ctrl_plain,
    // commands, one-cycle pulses
    output logic                                      ctrl_counter_clear,
    output logic                                      ctrl_hist_start,
    output logic                                      ctrl_spy_arm,
    output logic                                      ctrl_cal_start,
    output logic                                      ctrl_cal_stop,
    // active readout energy window
    output logic          [   DATA_W-1:0]             ctrl_filter_min,
    output logic          [   DATA_W-1:0]             ctrl_filter_max,
    // error injection
    output logic          [   DATA_W-1:0]             ctrl_inject,
    input  logic                                      inject_csr_done,
    output logic                                      ctrl_shadow_inject,
    output logic          [   ADDR_W-1:0]             ctrl_shadow_inject_addr,
    output logic          [          6:0]             ctrl_shadow_inject_bit
);

  localparam int unsigned TargetW = INJECT_TARGET_W;

  logic [NUM_PLAIN-1:0]             plain_read_hit;
  logic [NUM_PLAIN-1:0][DATA_W-1:0] plain_read_word;
  logic [   DATA_W-1:0]             command;
  logic                             command_write;
  logic                             inject_write;
  logic [   DATA_W-1:0]             inject_d;
  logic [  TargetW-1:0]             inject_target_d;
  logic                             filter_latch;
  logic                             inject_hit;
  logic                             command_hit;
  logic                             filter_min_hit;
  logic                             filter_max_hit;
  logic [   DATA_W-1:0]             read_data;

  // plain read-write registers
  for (genvar index = 0; index < NUM_PLAIN; index++) begin : g_plain
    localparam logic [ADDR_W-1:0] Addr = plain_addr(index);
    localparam logic [DATA_W-1:0] Mask = plain_mask(index);
    localparam logic [DATA_W-1:0] Reset = plain_reset(index);

    logic write_hit;

    assign write_hit = apb_ctrl_write.valid && apb_ctrl_write.addr == Addr;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctrl_plain[index] <= Reset;
      end else if (write_hit) begin
        ctrl_plain[index] <=
            masked_write(ctrl_plain[index], apb_ctrl_write.data, apb_ctrl_write.mask, Mask);
      end
    end

    assign plain_read_hit[index]  = apb_ctrl_addr == Addr;
    assign plain_read_word[index] = plain_read_hit[index] ? ctrl_plain[index] : '0;
  end

  // Commands act at the edge that completes their write, so a read that
  // follows at once sees their result.
  assign command_write = apb_ctrl_write.valid && apb_ctrl_write.addr == CMD_ADDR;
  assign command = command_write ? apb_ctrl_write.data & apb_ctrl_write.mask & CMD_MASK : '0;

  assign ctrl_counter_clear = command[CMD_COUNTER_CLEAR_LSB];
  assign ctrl_hist_start = command[CMD_HIST_START_LSB];
  assign filter_latch = command[CMD_FILTER_LATCH_LSB];
  assign ctrl_spy_arm = command[CMD_SPY_ARM_LSB];

  // a write with both calibration bits set is a stop
  assign ctrl_cal_start = command[CMD_CAL_START_LSB] && !command[CMD_CAL_STOP_LSB];
  assign ctrl_cal_stop = command[CMD_CAL_STOP_LSB];

  // readout energy window, copied from the staged pair by the latch command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_filter_min <= FILTER_MIN_RESET;
      ctrl_filter_max <= FILTER_MAX_RESET;
    end else if (filter_latch) begin
      ctrl_filter_min <= ctrl_plain[PLAIN_FILTER_MIN_STAGE] & FILTER_MIN_MASK;
      ctrl_filter_max <= ctrl_plain[PLAIN_FILTER_MAX_STAGE] & FILTER_MAX_MASK;
    end
  end

  // Injection. The units clear the target with their done pulse. The
  // configuration target is used by its write and the reserved codes do
  // nothing, so neither is stored.
  assign inject_write = apb_ctrl_write.valid && apb_ctrl_write.addr == INJECT_ADDR;
  assign inject_d = masked_write(
      ctrl_inject, apb_ctrl_write.data, apb_ctrl_write.mask, INJECT_MASK
  );
  assign inject_target_d = inject_d[INJECT_TARGET_LSB+:TargetW];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_inject <= INJECT_RESET;
    end else if (inject_write) begin
      ctrl_inject <= inject_d;
      if (inject_target_d == TargetW'(INJECT_CONFIG) ||
          inject_target_d > TargetW'(INJECT_LB_CAND)) begin
        ctrl_inject[INJECT_TARGET_LSB+:TargetW] <= '0;
      end
    end else if (inject_csr_done) begin
      ctrl_inject[INJECT_TARGET_LSB+:TargetW] <= '0;
    end
  end

  assign ctrl_shadow_inject = inject_write && inject_target_d == TargetW'(INJECT_CONFIG);
  assign ctrl_shadow_inject_addr = ADDR_W'(ctrl_plain[PLAIN_INJECT_ADDR]);
  assign ctrl_shadow_inject_bit = inject_d[INJECT_BIT_A_LSB+:INJECT_BIT_A_W];

  // read decode
  assign inject_hit = apb_ctrl_addr == INJECT_ADDR;
  assign command_hit = apb_ctrl_addr == CMD_ADDR;
  assign filter_min_hit = apb_ctrl_addr == FILTER_MIN_ADDR;
  assign filter_max_hit = apb_ctrl_addr == FILTER_MAX_ADDR;

  always_comb begin
    read_data = '0;
    for (int index = 0; index < NUM_PLAIN; index++) begin
      read_data |= plain_read_word[index];
    end
    if (inject_hit) begin
      read_data |= ctrl_inject;
    end
    if (filter_min_hit) begin
      read_data |= ctrl_filter_min;
    end
    if (filter_max_hit) begin
      read_data |= ctrl_filter_max;
    end
  end

  assign ctrl_apb_read.hit = |{plain_read_hit, inject_hit, command_hit, filter_min_hit,
      filter_max_hit};
  assign ctrl_apb_read.read_only = filter_min_hit || filter_max_hit;
  assign ctrl_apb_read.data = read_data;

endmodule
