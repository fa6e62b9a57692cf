module gt_cal_miter_fv
  import gt_pkg::*;
#(
    parameter bit CHECK_STATE = 1,
    // mutant row whose register may differ, 59 or 60
    parameter int unsigned ROW = 59
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic            [FC_W-1:0] fc_cmd,
    input logic                       fc_strobe,
    input gt_timing_cfg_t             timing_cfg,
    input gt_cal_cfg_t                cal_cfg,
    input logic                       cal_start,
    input logic                       cal_stop,
    input gt_cal_outcome_t            outcome
);

  typedef struct packed {
    gt_cal_crossing_t                crossing;
    gt_cal_status_t                  status;
    gt_cal_events_t                  events;
    logic                            tp_valid;
    logic           [ CAL_AMP_W-1:0] tp_amplitude;
    logic           [NUM_TOWERS-1:0] tp_tower_mask;
  } outputs_t;

  outputs_t product;
  outputs_t mutant;

  // the timing unit takes the settings one cycle later, as at the top level
  gt_timing_cfg_t timing_cfg_q;
  always_ff @(posedge clk) timing_cfg_q <= timing_cfg;

  gt_timing_t    timing;
  gt_throttle_e  throttle;
  gt_throttle_e  throttle_next;
  logic          apply;
  logic          running;
  logic          synced;
  gt_oos_cause_t oos_cause;

  gt_tcd u_tcd (
      .clk                 (clk),
      .rst_n               (rst_n),
      .fc_tcd_cmd          (fc_cmd),
      .fc_tcd_strobe       (fc_strobe),
      .csr_tcd_timing_cfg  (timing_cfg_q),
      .csr_tcd_throttle_cfg('0),
      .l1b_tcd_open_slots  ('0),
      .l1b_tcd_fifo_count  ('0),
      .l1b_tcd_lost        (1'b0),
      .l1b_tcd_runs_full   (1'b0),
      .evb_tcd_occupancy   ('0),
      .tcd_timing          (timing),
      .tcd_throttle        (throttle),
      .tcd_throttle_next   (throttle_next),
      .tcd_csr_apply       (apply),
      .tcd_csr_running     (running),
      .tcd_csr_synced      (synced),
      .tcd_csr_oos_cause   (oos_cause)
  );

  // product sequencer
  gt_cal u_product (
      .clk             (clk),
      .rst_n           (rst_n),
      .tcd_timing      (timing),
      .fc_cal_strobe   (fc_strobe),
      .fc_cal_cmd      (fc_cmd),
      .csr_timing_cfg  (timing_cfg),
      .csr_cal_cfg     (cal_cfg),
      .csr_cal_start   (cal_start),
      .csr_cal_stop    (cal_stop),
      .l1b_cal_outcome (outcome),
      .cal_l1b_crossing(product.crossing),
      .cal_csr_status  (product.status),
      .cal_csr_events  (product.events),
      .tp_valid_o      (product.tp_valid),
      .tp_amplitude_o  (product.tp_amplitude),
      .tp_tower_mask_o (product.tp_tower_mask)
  );

  // mutated copy, same inputs
  gt_cal_mutant u_mutant (
      .clk             (clk),
      .rst_n           (rst_n),
      .tcd_timing      (timing),
      .fc_cal_strobe   (fc_strobe),
      .fc_cal_cmd      (fc_cmd),
      .csr_timing_cfg  (timing_cfg),
      .csr_cal_cfg     (cal_cfg),
      .csr_cal_start   (cal_start),
      .csr_cal_stop    (cal_stop),
      .l1b_cal_outcome (outcome),
      .cal_l1b_crossing(mutant.crossing),
      .cal_csr_status  (mutant.status),
      .cal_csr_events  (mutant.events),
      .tp_valid_o      (mutant.tp_valid),
      .tp_amplitude_o  (mutant.tp_amplitude),
      .tp_tower_mask_o (mutant.tp_tower_mask)
  );

  // settings and commands as the harness of the sequencer proofs constrains them
  logic           apply_q;
  gt_cal_cfg_t    cal_cfg_q;
  gt_timing_cfg_t timing_cfg_q2;

  always_ff @(posedge clk) begin
    apply_q       <= apply;
    cal_cfg_q     <= cal_cfg;
    timing_cfg_q2 <= timing_cfg;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assume (apply_q || (cal_cfg == cal_cfg_q && timing_cfg == timing_cfg_q2));
      assume (!(cal_start && cal_stop));
    end
  end

  // every register of the sequencer but the mutated one
  typedef struct packed {
    logic [1:0]                      command;
    logic                            sync_seen;
    logic                            bunch_zero;
    logic                            fire_hit;
    logic                            fire_late;
    logic [CAL_DELAY_W-1:0]          delay_less_one;
    logic                            delay_one;
    logic [CAL_PERIOD_W-1:0]         period_reload;
    gt_cal_step_cfg_t                step_cfg;
    logic                            target_next;
    logic                            target_xing;
    logic                            target_open;
    logic                            armed;
    logic                            running;
    logic                            finishing;
    logic                            done;
    logic                            firing_orbit;
    logic [CAL_PERIOD_W-1:0]         countdown;
    logic                            countdown_zero;
    logic [CAL_STEP_W-1:0]           step;
    logic [CAL_STEP_W:0]             step_next;
    logic [CAL_PULSE_W-1:0]          pulse;
    logic [CAL_PULSE_W-1:0]          pulse_next;
    logic [CAL_PASS_W-1:0]           passes;
    logic                            pending;
    logic [CAL_STEP_W-1:0]           record_step;
    logic [CAL_PULSE_W-1:0]          record_pulse;
    logic [XING_W-1:0]               record_before_xing;
    logic                            tp_valid;
    logic [CAL_AMP_W-1:0]            tp_amplitude;
    logic [NUM_TOWERS-1:0]           tp_tower_mask;
    gt_cal_events_t                  events;
    logic                            decide_next;
  } cal_state_t;

  cal_state_t product_state;
  cal_state_t mutant_state;

  assign product_state = '{
          command: u_product.command_q,
          sync_seen: u_product.sync_seen_q,
          bunch_zero: u_product.bunch_zero_s1_q,
          fire_hit: u_product.fire_hit_s1_q,
          fire_late: u_product.fire_late_s1_q,
          delay_less_one: u_product.delay_less_one_s1_q,
          delay_one: u_product.delay_one_s1_q,
          period_reload: u_product.period_reload_s1_q,
          step_cfg: u_product.step_cfg_s1_q,
          target_next: u_product.target_next_q,
          target_xing: u_product.target_xing_s1_q,
          target_open: u_product.target_open_s1_q,
          armed: u_product.armed_q,
          running: u_product.running_q,
          finishing: u_product.finishing_q,
          done: u_product.done_q,
          firing_orbit: u_product.firing_orbit_q,
          countdown: u_product.countdown_q,
          countdown_zero: u_product.countdown_zero_q,
          step: u_product.step_q,
          step_next: u_product.step_next_q,
          pulse: u_product.pulse_q,
          pulse_next: u_product.pulse_next_q,
          passes: u_product.passes_q,
          pending: u_product.pending_q,
          record_step: u_product.record_step_q,
          record_pulse: u_product.record_pulse_q,
          record_before_xing: u_product.record_before_xing_q,
          tp_valid: u_product.tp_valid_q,
          tp_amplitude: u_product.tp_amplitude_q,
          tp_tower_mask: u_product.tp_tower_mask_q,
          events: u_product.events_q,
          decide_next: u_product.decide_next_q
      };

  assign mutant_state = '{
          command: u_mutant.command_q,
          sync_seen: u_mutant.sync_seen_q,
          bunch_zero: u_mutant.bunch_zero_s1_q,
          fire_hit: u_mutant.fire_hit_s1_q,
          fire_late: u_mutant.fire_late_s1_q,
          delay_less_one: u_mutant.delay_less_one_s1_q,
          delay_one: u_mutant.delay_one_s1_q,
          period_reload: u_mutant.period_reload_s1_q,
          step_cfg: u_mutant.step_cfg_s1_q,
          target_next: u_mutant.target_next_q,
          target_xing: u_mutant.target_xing_s1_q,
          target_open: u_mutant.target_open_s1_q,
          armed: u_mutant.armed_q,
          running: u_mutant.running_q,
          finishing: u_mutant.finishing_q,
          done: u_mutant.done_q,
          firing_orbit: u_mutant.firing_orbit_q,
          countdown: u_mutant.countdown_q,
          countdown_zero: u_mutant.countdown_zero_q,
          step: u_mutant.step_q,
          step_next: u_mutant.step_next_q,
          pulse: u_mutant.pulse_q,
          pulse_next: u_mutant.pulse_next_q,
          passes: u_mutant.passes_q,
          pending: u_mutant.pending_q,
          record_step: u_mutant.record_step_q,
          record_pulse: u_mutant.record_pulse_q,
          record_before_xing: u_mutant.record_before_xing_q,
          tp_valid: u_mutant.tp_valid_q,
          tp_amplitude: u_mutant.tp_amplitude_q,
          tp_tower_mask: u_mutant.tp_tower_mask_q,
          events: u_mutant.events_q,
          decide_next: u_mutant.decide_next_q
      };

  // both copies start in reset
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;

  always @(*) begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // every output in every cycle
  always @(*) begin
    assert (mutant == product);
  end

  // Lemmas for the induction. The mutated register may differ while it is
  // not read, and the other one stays equal. period_one_s1_q (m59) is reloaded
  // in every cycle after reset and read only when a firing orbit begins, which
  // needs an armed or running sequencer. sync_prior_s1_q (m60) is reloaded at
  // every crossing start and read only at a decision of an armed sequencer. A
  // decision follows phase 1, which the timing unit reaches only in the cycle
  // of a crossing start, and the sequencer is armed only at a decision.
  logic period_one_free;
  logic sync_prior_free;

  assign period_one_free = (ROW == 59) && !(u_product.armed_q || u_product.running_q);
  assign sync_prior_free = (ROW == 60) && !u_product.armed_q && !u_product.decide_next_q
      && (!u_tcd.running_q || u_tcd.xing_start_q);

  if (CHECK_STATE) begin : g_state
    always @(*) begin
      assert (mutant_state == product_state);
      assert (u_tcd.running_q || (u_tcd.phase_q == '0 && !u_tcd.xing_start_q));
      assert (u_mutant.period_one_s1_q == u_product.period_one_s1_q || period_one_free);
      assert (u_mutant.sync_prior_s1_q == u_product.sync_prior_s1_q || sync_prior_free);
    end
  end

endmodule
