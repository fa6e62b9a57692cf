module gt_csr_status
  import gt_pkg::*;
  import gt_regs_pkg::*;
  import gt_csr_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    // register access
    input  logic            [           ADDR_W-1:0] apb_status_addr,
    output gt_csr_read_t                            status_apb_read,
    input  gt_csr_write_t                           apb_status_write,
    // state of the units
    input  logic            [          BUNCH_W-1:0] tcd_csr_bunch,
    input  logic            [          ORBIT_W-1:0] tcd_csr_orbit,
    input  gt_throttle_e                            tcd_csr_throttle,
    input  logic                                    tcd_csr_running,
    input  logic                                    tcd_csr_synced,
    input  gt_oos_cause_t                           tcd_csr_oos_cause,
    input  logic            [        NUM_LINKS-1:0] lrx_csr_locked,
    input  logic            [        NUM_LINKS-1:0] lrx_csr_lock_lost,
    input  gt_hist_status_t                         bxa_csr_hist_status,
    input  logic            [   NUM_HALO_PORTS-1:0] srp_csr_halo_missing,
    input  logic                                    l1b_csr_ecc_double,
    input  logic                                    l1b_csr_lost,
    input  logic                                    l1b_csr_run_merge,
    input  logic            [          EVENT_W-1:0] l1b_csr_next_event,
    input  logic            [        NUM_LINKS-1:0] rin_csr_readout_error,
    input  gt_cal_status_t                          cal_csr_status,
    input  logic                                    cal_csr_done,
    // events raised inside the register block
    input  logic                                    scrub_status_parity,
    input  logic                                    spy_status_done,
    input  logic                                    ldq_status_drop,
    // interrupt
    input  logic            [IRQ_MASK_ENABLE_W-1:0] ctrl_irq_mask,
    output logic                                    irq_o
);

  localparam int unsigned IrqW = IRQ_STATUS_LDQ_DROP_LSB + 1;
  localparam int unsigned PhasesPerWord = DATA_W / HIST_INDEX_W;
  localparam int unsigned PhaseWord = 14;
  localparam int unsigned NumReadWords = PhaseWord + HIST_PHASE_COUNT;

  function automatic logic [DATA_W-1:0] w1c_clear(gt_csr_write_t write, logic [ADDR_W-1:0] addr);
    return (write.valid && write.addr == addr) ? write.data & write.mask : '0;
  endfunction

  logic                                  hist_done_q;
  logic [     NUM_LINKS-1:0]             lock_lost_event_q;
  logic [               3:0]             oos_event;
  logic [               3:0]             oos_event_q;
  logic [NUM_HALO_PORTS-1:0]             halo_event_q;
  logic                                  ecc_double_q;
  logic                                  readout_error_q;
  logic                                  lost_q;
  logic                                  run_merge_q;
  logic                                  cal_done_q;
  logic [          IrqW-1:0]             irq_event;
  logic [          IrqW-1:0]             irq_status_q;
  logic [               3:0]             oos_cause_q;
  logic [     NUM_LINKS-1:0]             lock_lost_q;
  logic [NUM_HALO_PORTS-1:0]             halo_missing_q;
  logic [          IrqW-1:0]             irq_clear;
  logic [               3:0]             oos_clear;
  logic [     NUM_LINKS-1:0]             lock_lost_clear;
  logic [NUM_HALO_PORTS-1:0]             halo_clear;

  logic [  NumReadWords-1:0][ADDR_W-1:0] word_addr;
  logic [  NumReadWords-1:0][DATA_W-1:0] word_data;
  logic [  NumReadWords-1:0]             word_read_only;
  logic [  NumReadWords-1:0]             word_hit;

  // events, registered at the block edge
  assign oos_event = {
    tcd_csr_oos_cause.strobe_missing,
    tcd_csr_oos_cause.strobe_phase,
    tcd_csr_oos_cause.bc0_missing,
    tcd_csr_oos_cause.bc0_early
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_done_q       <= 1'b0;
      lock_lost_event_q <= '0;
      oos_event_q       <= '0;
      halo_event_q      <= '0;
      ecc_double_q      <= 1'b0;
      readout_error_q   <= 1'b0;
      lost_q            <= 1'b0;
      run_merge_q       <= 1'b0;
      cal_done_q        <= 1'b0;
    end else begin
      hist_done_q <= bxa_csr_hist_status.done;
      lock_lost_event_q <= lrx_csr_lock_lost;
      oos_event_q <= oos_event;
      halo_event_q <= srp_csr_halo_missing;
      ecc_double_q <= l1b_csr_ecc_double;
      readout_error_q <= |rin_csr_readout_error;
      lost_q <= l1b_csr_lost;
      run_merge_q <= l1b_csr_run_merge;
      cal_done_q <= cal_csr_done;
    end
  end

  // interrupt sources
  always_comb begin
    irq_event = '0;
    irq_event[IRQ_STATUS_OUT_OF_SYNC_LSB] = |oos_event_q;
    irq_event[IRQ_STATUS_FULL_LSB] = lost_q;
    irq_event[IRQ_STATUS_LOCK_LOST_LSB] = |lock_lost_event_q;
    irq_event[IRQ_STATUS_ECC_DOUBLE_LSB] = ecc_double_q;
    irq_event[IRQ_STATUS_PARITY_LSB] = scrub_status_parity;
    irq_event[IRQ_STATUS_HIST_DONE_LSB] = bxa_csr_hist_status.done && !hist_done_q;
    irq_event[IRQ_STATUS_SPY_DONE_LSB] = spy_status_done;
    irq_event[IRQ_STATUS_HALO_MISSING_LSB] = |halo_event_q;
    irq_event[IRQ_STATUS_READOUT_ERROR_LSB] = readout_error_q;
    irq_event[IRQ_STATUS_RUN_MERGE_LSB] = run_merge_q;
    irq_event[IRQ_STATUS_CAL_DONE_LSB] = cal_done_q;
    irq_event[IRQ_STATUS_LDQ_DROP_LSB] = ldq_status_drop;
  end

  // Sticky status bits. An event in the same cycle as a write of 1 to its
  // bit sets it, so no event is lost.

  assign irq_clear = IrqW'(w1c_clear(apb_status_write, IRQ_STATUS_ADDR));
  assign oos_clear = 4'(w1c_clear(apb_status_write, OOS_CAUSE_ADDR));
  assign lock_lost_clear = NUM_LINKS'(w1c_clear(apb_status_write, LRX_LOCK_LOST_ADDR));
  assign halo_clear = NUM_HALO_PORTS'(w1c_clear(apb_status_write, HALO_MISSING_ADDR));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q   <= '0;
      oos_cause_q    <= '0;
      lock_lost_q    <= '0;
      halo_missing_q <= '0;
    end else begin
      irq_status_q   <= (irq_status_q & ~irq_clear) | irq_event;
      oos_cause_q    <= (oos_cause_q & ~oos_clear) | oos_event_q;
      lock_lost_q    <= (lock_lost_q & ~lock_lost_clear) | lock_lost_event_q;
      halo_missing_q <= (halo_missing_q & ~halo_clear) | halo_event_q;
    end
  end

  assign irq_o = |(irq_status_q & ctrl_irq_mask);

  // register words
  always_comb begin
    word_addr = '0;
    word_data = '0;
    word_read_only = '1;

    word_addr[0] = ID_ADDR;
    word_data[0] = ID_RESET;

    word_addr[1] = STATUS_ADDR;
    word_data[1][STATUS_THROTTLE_LSB+:STATUS_THROTTLE_W] = tcd_csr_throttle;
    word_data[1][STATUS_RUNNING_LSB] = tcd_csr_running;
    word_data[1][STATUS_SYNCED_LSB] = tcd_csr_synced;
    word_data[1][STATUS_HIST_BUSY_LSB] = bxa_csr_hist_status.busy;

    word_addr[2] = OOS_CAUSE_ADDR;
    word_data[2][3:0] = oos_cause_q;
    word_read_only[2] = 1'b0;

    word_addr[3] = IRQ_STATUS_ADDR;
    word_data[3][IrqW-1:0] = irq_status_q;
    word_read_only[3] = 1'b0;

    word_addr[4] = BUNCH_ADDR;
    word_data[4][BUNCH_VALUE_LSB+:BUNCH_VALUE_W] = tcd_csr_bunch;

    word_addr[5] = ORBIT_ADDR;
    word_data[5][ORBIT_VALUE_LSB+:ORBIT_VALUE_W] = tcd_csr_orbit;

    word_addr[6] = NEXT_EVENT_ADDR;
    word_data[6][NEXT_EVENT_VALUE_LSB+:NEXT_EVENT_VALUE_W] = l1b_csr_next_event;

    word_addr[7] = LRX_LOCKED_ADDR;
    word_data[7][LRX_LOCKED_VALUE_LSB+:LRX_LOCKED_VALUE_W] = lrx_csr_locked;

    word_addr[8] = LRX_LOCK_LOST_ADDR;
    word_data[8][LRX_LOCK_LOST_VALUE_LSB+:LRX_LOCK_LOST_VALUE_W] = lock_lost_q;
    word_read_only[8] = 1'b0;

    word_addr[9] = HIST_STATUS_ADDR;
    word_data[9][HIST_STATUS_BUSY_LSB] = bxa_csr_hist_status.busy;
    word_data[9][HIST_STATUS_DONE_LSB] = bxa_csr_hist_status.done;
    word_data[9][HIST_STATUS_APPLIED_LSB] = bxa_csr_hist_status.applied;

    word_addr[10] = HIST_NO_GAP_ADDR;
    word_data[10][HIST_NO_GAP_VALUE_LSB+:HIST_NO_GAP_VALUE_W] = bxa_csr_hist_status.no_gap;

    word_addr[11] = HIST_OUT_OF_RANGE_ADDR;
    word_data[11][HIST_OUT_OF_RANGE_VALUE_LSB+:HIST_OUT_OF_RANGE_VALUE_W] =
        bxa_csr_hist_status.out_of_range;

    word_addr[12] = HALO_MISSING_ADDR;
    word_data[12][HALO_MISSING_VALUE_LSB+:HALO_MISSING_VALUE_W] = halo_missing_q;
    word_read_only[12] = 1'b0;

    word_addr[13] = CAL_STATUS_ADDR;
    word_data[13][CAL_STATUS_ARMED_LSB] = cal_csr_status.armed;
    word_data[13][CAL_STATUS_RUNNING_LSB] = cal_csr_status.running;
    word_data[13][CAL_STATUS_DONE_LSB] = cal_csr_status.done;
    word_data[13][CAL_STATUS_PENDING_LSB] = cal_csr_status.pending;
    word_data[13][CAL_STATUS_STEP_LSB+:CAL_STATUS_STEP_W] = cal_csr_status.step;
    word_data[13][CAL_STATUS_PULSE_LSB+:CAL_STATUS_PULSE_W] = cal_csr_status.pulse;
    word_data[13][CAL_STATUS_PASS_LSB+:CAL_STATUS_PASS_W] = cal_csr_status.passes;

    for (int word = 0; word < HIST_PHASE_COUNT; word++) begin
      word_addr[PhaseWord+word] = HIST_PHASE_ADDR + ADDR_W'(word * HIST_PHASE_STRIDE);
      for (int link = 0; link < PhasesPerWord; link++) begin
        word_data[PhaseWord+word][HIST_INDEX_W*link+:HIST_INDEX_W] =
            bxa_csr_hist_status.phase[PhasesPerWord*word+link];
      end
    end
  end

  // read decode
  always_comb begin
    status_apb_read = '0;
    for (int word = 0; word < NumReadWords; word++) begin
      word_hit[word] = apb_status_addr == word_addr[word];
      if (word_hit[word]) begin
        status_apb_read.data |= word_data[word];
        status_apb_read.read_only |= word_read_only[word];
      end
    end
    status_apb_read.hit = |word_hit;
  end

endmodule
