module gt_rin_cov
  import gt_pkg::*;
  import gt_rin_pkg::*;
// verilator lint_off UNUSEDSIGNAL
// a cover module reads only the fields that its points watch
(
    input logic                                    clk,
    input logic                                    rst_n,
    input gt_timing_t                              tcd_timing,
    input logic             [LINK_WORD_W-1:0]      rl_rin_data,
    input logic                                    rl_rin_valid,
    input gt_slot_bcast_t                          l1b_rin_bcast,
    input logic                                    l1b_rin_bcast_valid,
    input logic                                    l1b_rin_timeout,
    input logic             [     SLOT_W-1:0]      l1b_rin_timeout_slot,
    input gt_close_t                               rin_evb_close,
    input logic                                    rin_evb_close_valid,
    input gt_rl_events_t                           rin_csr_events,
    input logic                                    parse_token_valid_s1,
    input gt_rin_token_t                           parse_token_s1,
    input logic                                    slots_target_valid,
    input logic             [     SLOT_W-1:0]      slots_target_slot,
    input logic             [  NUM_SLOTS-1:0]      slots_kill,
    input logic             [  NUM_SLOTS-1:0]      zs_in_flight,
    input logic                                    zs_retire_valid,
    input gt_rin_retire_t                          zs_retire,
    input gt_rin_write_t                           zs_write,
    // slot table and retiring channel, read inside the unit
    input gt_rin_slot_e     [  NUM_SLOTS-1:0]      slot_state,
    input logic             [  NUM_SLOTS-1:0][1:0] slot_flag,
    input gt_rin_time_cfg_t [  NUM_SLOTS-1:0]      slot_time_cfg,
    input gt_rin_channel_t                         retire_channel
);

  localparam int unsigned TrailerAge = 3;
  localparam logic [SAMPLE_W-1:0] Saturated = SAMPLE_W'(16'h7FFF);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [NUM_SLOTS-1:0][1:0] mode_q;
  gt_time_mode_e [NUM_SLOTS-1:0] time_mode_q;
  logic [TrailerAge-1:0] trailer_q;

  // suppression and timing modes of every slot, from its broadcast
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q      <= '0;
      time_mode_q <= {NUM_SLOTS{TIME_OFF}};
    end else if (l1b_rin_bcast_valid) begin
      mode_q[l1b_rin_bcast.slot]      <= l1b_rin_bcast.zs_mode;
      time_mode_q[l1b_rin_bcast.slot] <= l1b_rin_bcast.time_cfg.mode;
    end
  end

  // trailers on the port in the last cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trailer_q <= '0;
    end else begin
      trailer_q <= {
        trailer_q[TrailerAge-2:0],
        rl_rin_valid && rl_rin_data[LINK_WORD_W-1-:MARKER_W] == RL_TRAILER_MARKER
      };
    end
  end

  // slot close status
  c_close_ok :
  cover property (rin_evb_close_valid && rin_evb_close.status == CLOSE_OK);
  c_close_missing :
  cover property (rin_evb_close_valid && rin_evb_close.status == CLOSE_MISSING);
  c_close_timeout :
  cover property (rin_evb_close_valid && rin_evb_close.status == CLOSE_TIMEOUT);
  c_close_error :
  cover property (rin_evb_close_valid && rin_evb_close.status == CLOSE_ERROR);

  // suppression modes and the force mask
  c_zs_mode_off :
  cover property (l1b_rin_bcast_valid && l1b_rin_bcast.zs_mode == 2'd0);
  c_zs_mode_global :
  cover property (l1b_rin_bcast_valid && l1b_rin_bcast.zs_mode == 2'd1);
  c_zs_mode_selective :
  cover property (l1b_rin_bcast_valid && l1b_rin_bcast.zs_mode[1]);
  c_zs_forced_channel :
  cover property (rin_evb_close_valid && rin_evb_close.status == CLOSE_OK && mode_q[rin_evb_close.slot] != 2'd0
                  && rin_evb_close.forced_count != '0);

  // derandomizer reads
  c_derand_single :
  cover property (rin_csr_events.derand_single);
  c_derand_double :
  cover property (rin_csr_events.derand_double);

  // retiring channel, recomputed from its samples
  logic [1:0] retire_mode;
  logic retire_suppress;
  logic [1:0] retire_flag;
  gt_rin_time_cfg_t retire_cfg;
  int amplitude;
  int weight;
  int difference;
  logic below_pedestal;
  logic saturated;
  logic timed;
  logic late_dropped;
  logic late_kept;

  always_comb begin
    retire_mode = mode_q[zs_retire.slot];
    retire_suppress = time_mode_q[zs_retire.slot] inside {TIME_SUPPRESS, TIME_SUPPRESS_ALT};
    retire_flag = slot_flag[zs_retire.slot];
    retire_cfg = slot_time_cfg[zs_retire.slot];
    amplitude = 0;
    weight = 0;
    below_pedestal = 1'b0;
    saturated = 1'b0;
    for (int index = 0; index < SAMPLES_PER_CHANNEL; index++) begin
      difference = int'(zs_write.entry.samples[index]) - int'(retire_cfg.pedestal);
      if (difference > 0) begin
        amplitude += difference;
        weight += index * difference;
      end else if (difference < 0) begin
        below_pedestal = 1'b1;
      end
      if (zs_write.entry.samples[index] == Saturated) begin
        saturated = 1'b1;
      end
    end
    timed = amplitude > int'(retire_cfg.amp_min);
    late_dropped = zs_retire_valid && zs_retire.late && !zs_retire.kept;
    late_kept = zs_retire_valid && zs_retire.late && zs_retire.kept;
  end

  // timing modes
  c_time_mode_flag :
  cover property (l1b_rin_bcast_valid && l1b_rin_bcast.zs_mode != 2'd0 &&
                  l1b_rin_bcast.time_cfg.mode == TIME_FLAG);
  c_time_mode_suppress :
  cover property (l1b_rin_bcast_valid && l1b_rin_bcast.zs_mode != 2'd0 &&
                  l1b_rin_bcast.time_cfg.mode inside {TIME_SUPPRESS, TIME_SUPPRESS_ALT});
  c_time_listed :
  cover property (rin_evb_close_valid && rin_csr_events.listed != '0);

  // window edges
  c_time_at_low :
  cover property (zs_retire_valid && retire_channel.judged && timed &&
                  int'(retire_cfg.window_low) * amplitude == 32 * weight);
  c_time_at_high :
  cover property (zs_retire_valid && retire_channel.judged && timed &&
                  int'(retire_cfg.window_high) * amplitude == 32 * weight);
  c_time_amp_at_min :
  cover property (zs_retire_valid && retire_channel.judged && amplitude == int'(retire_cfg.amp_min));
  c_time_below_pedestal :
  cover property (zs_retire_valid && retire_channel.judged && timed && below_pedestal);
  c_time_saturated :
  cover property (zs_retire_valid && retire_channel.judged && saturated);

  // late channels by tower in suppress mode
  c_time_late_low :
  cover property (late_dropped && retire_suppress && retire_mode[1] && retire_flag == FLAG_LOW);
  c_time_late_medium :
  cover property (late_kept && retire_suppress && retire_mode[1] && retire_flag == FLAG_MEDIUM);
  c_time_late_high_nb :
  cover property (late_kept && retire_suppress && retire_mode[1] && retire_flag == FLAG_HIGH_NB);
  c_time_late_forced_tower :
  cover property (late_kept && retire_suppress && retire_flag == FLAG_FORCED);
  c_time_late_force_mask :
  cover property (late_kept && retire_suppress && zs_write.entry.forced &&
                  (retire_mode == 2'd1 || retire_flag == FLAG_LOW));
  c_time_drop_global :
  cover property (late_dropped && retire_mode == 2'd1);

  // packet ends with decisions in flight
  c_time_late_last_next_packet :
  cover property (zs_retire_valid && zs_retire.late &&
                  zs_retire.channel == CHANNEL_W'(CHANNELS_PER_TOWER - 1) &&
                  slots_target_valid && slots_target_slot != zs_retire.slot);
  c_time_timeout_after_trailer :
  cover property (l1b_rin_timeout && (slot_state[l1b_rin_timeout_slot] == SLOT_ENDED ||
                  (slot_state[l1b_rin_timeout_slot] == SLOT_FILLING && |trailer_q &&
                   zs_in_flight[l1b_rin_timeout_slot])));
  c_time_marker_in_flight :
  cover property (parse_token_valid_s1 && parse_token_s1.kind == TOKEN_HEADER &&
                  slots_target_valid && zs_in_flight[slots_target_slot] ##1 |(slots_kill & zs_in_flight));
  c_time_crc_in_flight :
  cover property (parse_token_valid_s1 && parse_token_s1.kind == TOKEN_END &&
                  parse_token_s1.check == CHECK_CRC && slots_target_valid &&
                  zs_in_flight[slots_target_slot] ##1 |(slots_kill & zs_in_flight));
  c_time_resync_in_flight :
  cover property (tcd_timing.resync && |zs_in_flight);

endmodule

bind gt_rin gt_rin_cov u_gt_rin_cov (
    .clk                 (clk),
    .rst_n               (rst_n),
    .tcd_timing          (tcd_timing),
    .rl_rin_data         (rl_rin_data),
    .rl_rin_valid        (rl_rin_valid),
    .l1b_rin_bcast       (l1b_rin_bcast),
    .l1b_rin_bcast_valid (l1b_rin_bcast_valid),
    .l1b_rin_timeout     (l1b_rin_timeout),
    .l1b_rin_timeout_slot(l1b_rin_timeout_slot),
    .rin_evb_close       (rin_evb_close),
    .rin_evb_close_valid (rin_evb_close_valid),
    .rin_csr_events      (rin_csr_events),
    .parse_token_valid_s1(parse_token_valid_s1),
    .parse_token_s1      (parse_token_s1),
    .slots_target_valid  (slots_target_valid),
    .slots_target_slot   (slots_target_slot),
    .slots_kill          (slots_kill),
    .zs_in_flight        (zs_in_flight),
    .zs_retire_valid     (zs_retire_valid),
    .zs_retire           (zs_retire),
    .zs_write            (zs_write),
    .slot_state          (u_slots.state_q),
    .slot_flag           (u_slots.flag_q),
    .slot_time_cfg       (u_slots.time_cfg_q),
    .retire_channel      (u_zs.retire_channel)
);
