module gt_rin_slots
  import gt_pkg::*;
  import gt_rin_pkg::*;
#(
    parameter int unsigned LINK_INDEX = 0
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      tcd_resync,
    // slot control
    // verilator lint_off UNUSEDSIGNAL
    // the calibration bit is for the event builder, whose settings are already in the word
    input  gt_slot_bcast_t                            l1b_rin_bcast,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                      l1b_rin_bcast_valid,
    input  logic             [CHANNELS_PER_TOWER-1:0] csr_rin_force_mask,
    input  logic                                      l1b_rin_timeout,
    input  logic             [            SLOT_W-1:0] l1b_rin_timeout_slot,
    input  logic                                      evb_rin_release,
    // token stream
    input  logic                                      parse_token_valid_s1,
    // verilator lint_off UNUSEDSIGNAL
    // channel and pair are for the suppression only
    input  gt_rin_token_t                             parse_token_s1,
    // verilator lint_on UNUSEDSIGNAL
    input  logic             [           BUNCH_W-1:0] parse_bunch_s1,
    input  logic             [           EVENT_W-1:0] parse_event,
    // packet in progress
    output logic                                      slots_target_valid,
    output logic             [            SLOT_W-1:0] slots_target_slot,
    output gt_rin_zs_cfg_t                            slots_target_cfg,
    output gt_rin_time_cfg_t [         NUM_SLOTS-1:0] slots_time_cfg,
    output logic             [         NUM_SLOTS-1:0] slots_kill,
    // decisions
    input  logic             [         NUM_SLOTS-1:0] zs_in_flight,
    input  logic                                      zs_retire_valid,
    input  gt_rin_retire_t                            zs_retire,
    input  gt_rin_totals_t                            zs_totals,
    // closes and results
    output gt_close_t                                 rin_evb_close,
    output logic                                      rin_evb_close_valid,
    input  logic             [            SLOT_W-1:0] evb_rin_meta_slot,
    output gt_rin_meta_t                              rin_evb_meta,
    output logic                                      slots_crc_error,
    output logic                                      slots_length_error,
    output logic                                      slots_header_mismatch,
    output logic                                      slots_missing,
    output logic                                      slots_timeout,
    output logic             [   CHANNEL_COUNT_W-1:0] slots_listed
);

  function automatic logic [SLOT_W-1:0] slot_index(logic [NUM_SLOTS-1:0] onehot);
    slot_index = '0;
    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      if (onehot[slot]) begin
        slot_index |= SLOT_W'(slot);
      end
    end
  endfunction

  gt_rin_slot_e     [      NUM_SLOTS-1:0]                         state_q;
  gt_close_e        [      NUM_SLOTS-1:0]                         status_q;
  logic             [      NUM_SLOTS-1:0]                         pending_q;
  gt_rin_tag_t      [      NUM_SLOTS-1:0]                         tag_q;
  gt_rin_zs_cfg_t   [      NUM_SLOTS-1:0]                         cfg_q;
  gt_rin_time_cfg_t [      NUM_SLOTS-1:0]                         time_cfg_q;
  logic             [      NUM_SLOTS-1:0][                   1:0] flag_q;
  logic             [      NUM_SLOTS-1:0][CHANNELS_PER_TOWER-1:0] kept_mask_q;
  logic             [      NUM_SLOTS-1:0][CHANNELS_PER_TOWER-1:0] late_mask_q;
  logic             [         SLOT_W-1:0]                         head_q;
  logic                                                           target_valid_q;
  logic             [         SLOT_W-1:0]                         target_slot_q;
  logic             [     KEPT_SUM_W-1:0]                         result_sum_q;
  logic             [CHANNEL_COUNT_W-1:0]                         result_forced_q;
  logic             [CHANNEL_COUNT_W-1:0]                         result_other_q;
  logic             [CHANNEL_COUNT_W-1:0]                         result_late_q;

  gt_rin_tag_t                                                    packet_tag;
  gt_rin_tag_t                                                    bcast_tag;
  gt_rin_zs_cfg_t                                                 bcast_cfg;
  gt_rin_time_cfg_t                                               bcast_time_cfg;
  logic                                                           bcast_suppress;
  logic             [                1:0]                         bcast_flag;
  logic             [      NUM_SLOTS-1:0]                         bcast_hit;
  logic             [      NUM_SLOTS-1:0]                         match_s1;

  logic                                                           apply_valid_s2;
  gt_rin_token_e                                                  apply_kind_s2;
  logic                                                           apply_live_s2;
  gt_rin_check_e                                                  apply_check_s2;
  logic             [      NUM_SLOTS-1:0]                         apply_match_s2;

  logic             [      NUM_SLOTS-1:0][            SLOT_W-1:0] position;
  logic             [      NUM_SLOTS-1:0][         NUM_SLOTS-1:0] older_than;
  logic             [      NUM_SLOTS-1:0][         NUM_SLOTS-1:0] younger_than;

  logic             [      NUM_SLOTS-1:0]                         timeout_hit;
  logic             [      NUM_SLOTS-1:0]                         open_now;
  logic                                                           target_alive;
  logic                                                           tag_apply;
  logic                                                           end_apply;
  logic                                                           target_ends;
  logic                                                           target_done;
  logic             [      NUM_SLOTS-1:0]                         ended;
  logic             [      NUM_SLOTS-1:0]                         drained;
  logic             [      NUM_SLOTS-1:0]                         filling_now;
  logic             [      NUM_SLOTS-1:0]                         candidate;
  logic             [      NUM_SLOTS-1:0]                         chosen;
  logic             [      NUM_SLOTS-1:0]                         missing;
  logic                                                           matched;
  logic                                                           fill;
  logic             [      NUM_SLOTS-1:0]                         close_set;
  gt_close_e        [      NUM_SLOTS-1:0]                         close_status;
  logic                                                           close_ok;

  logic             [      NUM_SLOTS-1:0]                         pick;
  logic             [         SLOT_W-1:0]                         pick_slot;
  gt_close_e                                                      pick_status;
  logic                                                           close_valid_q;
  logic                                                           close_counted;
  gt_close_t                                                      close_q;
  logic             [CHANNEL_COUNT_W-1:0]                         close_listed_q;
  logic                                                           crc_error_q;
  logic                                                           length_error_q;
  logic                                                           header_mismatch_q;

  // broadcast resolved for this link
  assign bcast_tag.event_number = l1b_rin_bcast.event_number;
  assign bcast_tag.bunch = l1b_rin_bcast.bunch;
  assign bcast_flag = l1b_rin_bcast.flag[LINK_INDEX];
  assign bcast_cfg.keep_all = l1b_rin_bcast.zs_mode == 2'd0;
  assign bcast_cfg.threshold = (l1b_rin_bcast.zs_mode == 2'd1 || bcast_flag == FLAG_LOW) ?
      l1b_rin_bcast.zs_normal : l1b_rin_bcast.zs_minimal;
  assign bcast_cfg.force_mask = csr_rin_force_mask;

  // Timing judges only where suppression runs, and may drop only where the
  // normal threshold applies and the flag does not force the tower.
  assign bcast_suppress = l1b_rin_bcast.time_cfg.mode inside {TIME_SUPPRESS, TIME_SUPPRESS_ALT};
  assign bcast_cfg.judge = l1b_rin_bcast.time_cfg.mode != TIME_OFF && l1b_rin_bcast.zs_mode != 2'd0;
  assign bcast_cfg.drop = bcast_suppress &&
      ((l1b_rin_bcast.zs_mode == 2'd1 && bcast_flag != FLAG_FORCED) ||
       (l1b_rin_bcast.zs_mode[1] && bcast_flag == FLAG_LOW));
  assign bcast_time_cfg.pedestal = l1b_rin_bcast.time_cfg.pedestal;
  assign bcast_time_cfg.amp_min = l1b_rin_bcast.time_cfg.amp_min;
  assign bcast_time_cfg.window_low = l1b_rin_bcast.time_cfg.window_low;
  assign bcast_time_cfg.window_high = l1b_rin_bcast.time_cfg.window_high;

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_bcast_hit
    assign bcast_hit[slot] = l1b_rin_bcast_valid && l1b_rin_bcast.slot == SLOT_W'(slot);
  end

  // tag compare
  assign packet_tag.event_number = parse_event;
  assign packet_tag.bunch = parse_bunch_s1;

  // A slot broadcast in the compare cycle is compared with its new tag, so
  // that the apply cycle sees the slot and its tag as they will be.
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_match
    assign match_s1[slot] = bcast_hit[slot] ? bcast_tag == packet_tag : tag_q[slot] == packet_tag;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_valid_s2 <= 1'b0;
      apply_kind_s2  <= TOKEN_HEADER;
      apply_live_s2  <= 1'b0;
      apply_check_s2 <= CHECK_OK;
      apply_match_s2 <= '0;
    end else begin
      apply_valid_s2 <= parse_token_valid_s1 && parse_token_s1.kind != TOKEN_DATA && !tcd_resync;
      if (parse_token_valid_s1) begin
        apply_kind_s2  <= parse_token_s1.kind;
        apply_live_s2  <= parse_token_s1.live;
        apply_check_s2 <= parse_token_s1.check;
        apply_match_s2 <= match_s1;
      end
    end
  end

  // ring order, the slots allocated before and after each slot
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_position
    assign position[slot] = SLOT_W'(slot) - head_q;
  end

  for (genvar first = 0; first < NUM_SLOTS; first++) begin : g_older
    for (genvar second = 0; second < NUM_SLOTS; second++) begin : g_pair
      assign older_than[second][first]   = position[first] < position[second];
      assign younger_than[first][second] = position[first] < position[second];
    end
  end

  // closes that are not the packet's own
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_open
    assign timeout_hit[slot] = l1b_rin_timeout && l1b_rin_timeout_slot == SLOT_W'(slot) &&
        (state_q[slot] == SLOT_OPEN || state_q[slot] == SLOT_FILLING);
    assign open_now[slot] = state_q[slot] == SLOT_OPEN && !timeout_hit[slot];
    assign filling_now[slot] = state_q[slot] == SLOT_FILLING;
  end

  assign target_alive = target_valid_q && !timeout_hit[target_slot_q] && !bcast_hit[target_slot_q];

  // match against every open slot, oldest first
  assign tag_apply = apply_valid_s2 && apply_kind_s2 == TOKEN_TAG && apply_live_s2;
  assign end_apply = apply_valid_s2 && apply_kind_s2 == TOKEN_END;
  assign target_ends = apply_valid_s2 && apply_kind_s2 != TOKEN_TAG && target_alive;
  assign candidate = tag_apply ? apply_match_s2 & open_now : '0;

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_choose
    assign chosen[slot]  = candidate[slot] && !(|(candidate & older_than[slot]));
    assign missing[slot] = open_now[slot] && |(chosen & younger_than[slot]);
  end

  assign matched = |chosen;
  assign fill = matched && apply_check_s2 == CHECK_OK;
  assign close_ok = end_apply && apply_check_s2 == CHECK_OK;
  assign target_done = target_ends && close_ok;

  // A good trailer leaves the slot ENDED until the last decision of its
  // packet has retired, which may be in this cycle.
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_ended
    assign ended[slot]   = target_done && target_slot_q == SLOT_W'(slot);
    assign drained[slot] = state_q[slot] == SLOT_ENDED && !zs_in_flight[slot];
  end

  always_comb begin
    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      close_set[slot]    = 1'b0;
      close_status[slot] = CLOSE_ERROR;
      if (timeout_hit[slot]) begin
        close_set[slot]    = 1'b1;
        close_status[slot] = CLOSE_TIMEOUT;
      end else if (missing[slot]) begin
        close_set[slot]    = 1'b1;
        close_status[slot] = CLOSE_MISSING;
      end else if (chosen[slot] && !fill) begin
        close_set[slot] = 1'b1;
      end else if (target_ends && !close_ok && target_slot_q == SLOT_W'(slot)) begin
        close_set[slot] = 1'b1;
      end else if (drained[slot]) begin
        close_set[slot]    = 1'b1;
        close_status[slot] = CLOSE_OK;
      end
    end
  end

  // packet in progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_valid_q <= 1'b0;
      target_slot_q  <= '0;
    end else if (tcd_resync) begin
      target_valid_q <= 1'b0;
    end else if (fill) begin
      target_valid_q <= 1'b1;
      target_slot_q  <= slot_index(chosen);
    end else begin
      target_valid_q <= target_alive && !target_ends;
    end
  end

  // decisions of a slot closed early are dropped
  assign slots_kill = close_set & filling_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_sum_q    <= '0;
      result_forced_q <= '0;
      result_other_q  <= '0;
      result_late_q   <= '0;
    end else if (|drained) begin
      result_sum_q    <= zs_totals.kept_sum;
      result_forced_q <= zs_totals.forced_count;
      result_other_q  <= zs_totals.other_count;
      result_late_q   <= zs_totals.late_count;
    end
  end

  // slot table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= {NUM_SLOTS{SLOT_FREE}};
      status_q  <= {NUM_SLOTS{CLOSE_OK}};
      pending_q <= '0;
      flag_q    <= '0;
    end else if (tcd_resync) begin
      state_q   <= {NUM_SLOTS{SLOT_FREE}};
      pending_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
        if (bcast_hit[slot]) begin
          state_q[slot]   <= SLOT_OPEN;
          status_q[slot]  <= CLOSE_OK;
          pending_q[slot] <= 1'b0;
          flag_q[slot]    <= bcast_flag;
        end else if (evb_rin_release && head_q == SLOT_W'(slot)) begin
          state_q[slot] <= SLOT_FREE;
        end else if (close_set[slot]) begin
          state_q[slot]   <= SLOT_CLOSED;
          status_q[slot]  <= close_status[slot];
          pending_q[slot] <= 1'b1;
        end else if (ended[slot]) begin
          state_q[slot] <= SLOT_ENDED;
        end else if (chosen[slot]) begin
          state_q[slot] <= SLOT_FILLING;
        end
        if (pick[slot]) begin
          pending_q[slot] <= 1'b0;
        end
      end
    end
  end

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot_data
    always_ff @(posedge clk) begin
      if (bcast_hit[slot]) begin
        tag_q[slot]      <= bcast_tag;
        cfg_q[slot]      <= bcast_cfg;
        time_cfg_q[slot] <= bcast_time_cfg;
      end
    end
  end

  // kept and late masks, set as decisions retire
  // A close with an error or timeout empties the masks of a slot whose
  // packet had already retired decisions.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_mask_q <= '0;
      late_mask_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
        if (bcast_hit[slot] || (close_set[slot] && close_status[slot] != CLOSE_OK)) begin
          kept_mask_q[slot] <= '0;
          late_mask_q[slot] <= '0;
        end else if (zs_retire_valid && zs_retire.slot == SLOT_W'(slot)) begin
          if (zs_retire.kept) begin
            kept_mask_q[slot][zs_retire.channel] <= 1'b1;
          end
          if (zs_retire.late) begin
            late_mask_q[slot][zs_retire.channel] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
    end else if (tcd_resync) begin
      head_q <= '0;
    end else if (evb_rin_release) begin
      head_q <= head_q + 1'b1;
    end
  end

  // close queue, oldest pending slot first
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_pick
    assign pick[slot] = pending_q[slot] && !(|(pending_q & older_than[slot]));
  end

  assign pick_slot   = slot_index(pick);
  assign pick_status = status_q[pick_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_valid_q  <= 1'b0;
      close_q        <= '0;
      close_listed_q <= '0;
    end else begin
      close_valid_q <= |pending_q && !tcd_resync;
      if (|pending_q) begin
        close_q.slot   <= pick_slot;
        close_q.status <= pick_status;
        if (pick_status == CLOSE_OK) begin
          close_q.kept_sum     <= result_sum_q;
          close_q.forced_count <= result_forced_q;
          close_q.other_count  <= result_other_q;
          close_listed_q       <= result_late_q;
        end else begin
          close_q.kept_sum     <= '0;
          close_q.forced_count <= '0;
          close_q.other_count  <= '0;
          close_listed_q       <= '0;
        end
      end
    end
  end

  // packet error pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_error_q       <= 1'b0;
      length_error_q    <= 1'b0;
      header_mismatch_q <= 1'b0;
    end else begin
      crc_error_q <= target_ends && end_apply && apply_check_s2 == CHECK_CRC && !tcd_resync;
      length_error_q <= !tcd_resync && ((target_ends && apply_check_s2 != CHECK_CRC &&
          !close_ok) || (matched && !fill));
      header_mismatch_q <= tag_apply && !matched && !tcd_resync;
    end
  end

  // outputs
  assign slots_target_valid = target_valid_q;
  assign slots_target_slot = target_slot_q;
  assign slots_target_cfg = cfg_q[target_slot_q];
  assign slots_time_cfg = time_cfg_q;

  // A close registered in the cycle before a resync still leaves in the resync
  // cycle. The event builder drops it there, and it is not counted here.
  assign rin_evb_close = close_q;
  assign rin_evb_close_valid = close_valid_q;
  assign close_counted = close_valid_q && !tcd_resync;

  assign rin_evb_meta.status = status_q[evb_rin_meta_slot];
  assign rin_evb_meta.flag = flag_q[evb_rin_meta_slot];
  assign rin_evb_meta.kept_mask = kept_mask_q[evb_rin_meta_slot];
  assign rin_evb_meta.late_mask = late_mask_q[evb_rin_meta_slot];

  assign slots_crc_error = crc_error_q;
  assign slots_length_error = length_error_q;
  assign slots_header_mismatch = header_mismatch_q;
  assign slots_missing = close_counted && close_q.status == CLOSE_MISSING;
  assign slots_timeout = close_counted && close_q.status == CLOSE_TIMEOUT;
  assign slots_listed = close_counted ? close_listed_q : '0;

endmodule
