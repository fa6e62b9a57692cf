module gt_rin_slots_fv
  import gt_pkg::*;
  import gt_rin_pkg::*;
(
    input logic                                    clk,
    input logic                                    resync,
    // slot control from the latency buffer and the event builder
    input gt_slot_bcast_t                          bcast,
    input logic                                    bcast_valid,
    input logic           [CHANNELS_PER_TOWER-1:0] force_mask,
    input logic                                    timeout,
    input logic           [            SLOT_W-1:0] timeout_slot,
    input logic                                    release_slot,
    input logic           [            SLOT_W-1:0] meta_slot,
    // packet tokens, in the order that the parser frames them
    input logic                                    token_valid,
    input gt_rin_token_t                           token,
    input logic           [       LINK_WORD_W-1:0] word,
    input logic           [           EVENT_W-1:0] event_number,
    // window compare of the channel at the retire stage, any value
    input logic                                    outside
);

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;
  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  logic                                   target_valid;
  logic             [         SLOT_W-1:0] target_slot;
  gt_rin_zs_cfg_t                         target_cfg;
  gt_rin_time_cfg_t [      NUM_SLOTS-1:0] time_cfg;
  logic             [      NUM_SLOTS-1:0] kill;
  logic             [      NUM_SLOTS-1:0] in_flight;
  logic                                   retire_valid;
  gt_rin_retire_t                         retire;
  logic             [         SLOT_W-1:0] slot_s4;
  logic             [CHANNEL_COUNT_W-1:0] listed;
  gt_rin_totals_t                         totals;
  gt_close_t                              close;
  logic                                   close_valid;
  gt_rin_meta_t                           meta;
  logic                                   crc_error;
  logic                                   length_error;
  logic                                   header_mismatch;
  logic                                   missing;
  logic                                   timed_out;
  logic                                   write_valid;
  gt_rin_write_t                          write;

  gt_rin_slots #(
      .LINK_INDEX(0)
  ) u_slots (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tcd_resync           (resync),
      .l1b_rin_bcast        (bcast),
      .l1b_rin_bcast_valid  (bcast_valid),
      .csr_rin_force_mask   (force_mask),
      .l1b_rin_timeout      (timeout),
      .l1b_rin_timeout_slot (timeout_slot),
      .evb_rin_release      (release_slot),
      .parse_token_valid_s1 (token_valid),
      .parse_token_s1       (token),
      .parse_bunch_s1       (word[LENGTH_W+:BUNCH_W]),
      .parse_event          (event_number),
      .slots_target_valid   (target_valid),
      .slots_target_slot    (target_slot),
      .slots_target_cfg     (target_cfg),
      .slots_time_cfg       (time_cfg),
      .slots_kill           (kill),
      .zs_in_flight         (in_flight),
      .zs_retire_valid      (retire_valid),
      .zs_retire            (retire),
      .zs_totals            (totals),
      .rin_evb_close        (close),
      .rin_evb_close_valid  (close_valid),
      .evb_rin_meta_slot    (meta_slot),
      .rin_evb_meta         (meta),
      .slots_crc_error      (crc_error),
      .slots_length_error   (length_error),
      .slots_header_mismatch(header_mismatch),
      .slots_missing        (missing),
      .slots_timeout        (timed_out),
      .slots_listed         (listed)
  );

  gt_rin_zs u_zs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tcd_resync          (resync),
      .parse_token_valid_s1(token_valid),
      .parse_token_s1      (token),
      .parse_word_s1       (word),
      .slots_target_valid  (target_valid),
      .slots_target_slot   (target_slot),
      .slots_target_cfg    (target_cfg),
      .slots_kill          (kill),
      .time_outside_s6     (outside),
      .zs_slot_s4          (slot_s4),
      .zs_in_flight        (in_flight),
      .zs_retire_valid     (retire_valid),
      .zs_retire           (retire),
      .zs_totals           (totals),
      .zs_write_valid      (write_valid),
      .zs_write            (write)
  );

  // ring of the link, from broadcast to release
  logic [SLOT_W-1:0] head_q;
  logic [SLOT_W:0] count_q;
  logic [NUM_SLOTS-1:0] held_q;
  logic [NUM_SLOTS-1:0] closed_q;
  logic [NUM_SLOTS-1:0] timed_q;
  logic [SLOT_W-1:0] write_slot;
  logic bcast_new;

  assign write_slot = write.addr[CHANNEL_W+:SLOT_W];
  assign bcast_new  = bcast_valid && !resync;

  // The parser gives a tag token only right after a header token, and data
  // and end tokens only inside a packet.
  gt_rin_token_e last_kind_q;
  logic inside_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_kind_q <= TOKEN_HEADER;
      inside_q    <= 1'b0;
    end else if (token_valid) begin
      last_kind_q <= token.kind;
      inside_q    <= token.kind != TOKEN_END;
    end
  end

  // A resync stops the token of its cycle in the parser and marks the rest
  // of the packet as dropped, until the next header.
  logic resync_q;
  logic live_q;
  logic live;

  assign live = !resync_q && ((token_valid && token.kind == TOKEN_HEADER) || live_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resync_q <= 1'b0;
      live_q   <= 1'b0;
    end else begin
      resync_q <= resync;
      live_q   <= live;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assume (!(resync_q && token_valid));
      assume (!token_valid || token.live == (token.kind == TOKEN_HEADER || live_q));
      assume (!token_valid || token.kind != TOKEN_TAG || (inside_q && last_kind_q == TOKEN_HEADER));
      assume (!token_valid || token.kind != TOKEN_DATA
              || (inside_q && last_kind_q != TOKEN_HEADER));
      assume (!token_valid || token.kind != TOKEN_END || inside_q);
    end
  end

  // contracts of the latency buffer and the event builder
  always @(posedge clk) begin
    if (rst_n) begin
      // broadcast in ring order into a free slot
      assume (!bcast_new || (count_q < (SLOT_W + 1)'(NUM_SLOTS)
                             && bcast.slot == head_q + SLOT_W'(count_q)));
      // time-out once, of a broadcast slot
      assume (!timeout || (held_q[timeout_slot] && !timed_q[timeout_slot]));
      // Release of the oldest slot once this link has closed it. A release
      // registered before a resync can meet it, so any release is allowed then.
      assume (!release_slot || resync || (count_q != '0 && closed_q[head_q]));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || resync) begin
      head_q   <= '0;
      count_q  <= '0;
      held_q   <= '0;
      closed_q <= '0;
      timed_q  <= '0;
    end else begin
      if (release_slot) begin
        head_q <= head_q + 1'b1;
        held_q[head_q] <= 1'b0;
      end
      count_q <= count_q + (SLOT_W + 1)'(bcast_new) - (SLOT_W + 1)'(release_slot);
      if (close_valid) begin
        closed_q[close.slot] <= 1'b1;
      end
      if (timeout) begin
        timed_q[timeout_slot] <= 1'b1;
      end
      if (bcast_new) begin
        held_q[bcast.slot]   <= 1'b1;
        closed_q[bcast.slot] <= 1'b0;
        timed_q[bcast.slot]  <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // a slot is closed once, and only while this link holds it
      assert (!close_valid || (held_q[close.slot] && !closed_q[close.slot]));
      // the derandomizer is written only in a held slot not yet closed
      assert (!write_valid || (held_q[write_slot] && !closed_q[write_slot]
                               && !(close_valid && close.slot == write_slot)));
      // no decision is written to a slot that has left the filling states
      assert (!retire_valid || u_slots.state_q[retire.slot] == SLOT_FILLING
              || u_slots.state_q[retire.slot] == SLOT_ENDED);
      cover (write_valid && write_slot == 3'd2 && head_q == 3'd1);
      cover (close_valid && close.status == CLOSE_OK && release_slot);
      cover (close_valid && close.status == CLOSE_TIMEOUT);
      cover (retire_valid && u_slots.state_q[retire.slot] == SLOT_ENDED && token_valid
             && token.kind == TOKEN_TAG);
    end
  end

  // lemmas for k-induction
  always @(posedge clk) begin
    if (rst_n) begin
      assert (u_slots.head_q == head_q);
      assert (u_slots.apply_kind_s2 == last_kind_q);
      assert (!(last_kind_q == TOKEN_HEADER && inside_q && !u_slots.apply_valid_s2)
              || !u_slots.target_valid_q);
      assert (!(u_slots.target_valid_q && u_slots.apply_valid_s2
                && u_slots.apply_kind_s2 == TOKEN_TAG));
      assert (count_q <= (SLOT_W + 1)'(NUM_SLOTS));
      assert (!u_slots.close_valid_q || held_q[u_slots.close_q.slot]);
      assert (!u_slots.target_valid_q || u_slots.state_q[u_slots.target_slot_q] == SLOT_FILLING);
      for (int index = 0; index < NUM_SLOTS; index++) begin
        assert (held_q[index] == ((SLOT_W + 1)'(SLOT_W'(SLOT_W'(index) - head_q)) < count_q));
        assert (held_q[index] || u_slots.state_q[index] == SLOT_FREE);
        assert (!held_q[index] || u_slots.state_q[index] != SLOT_FREE);
        assert (!held_q[index] || (u_slots.state_q[index] == SLOT_CLOSED) ==
                (closed_q[index] || u_slots.pending_q[index]
                 || (u_slots.close_valid_q && u_slots.close_q.slot == SLOT_W'(index))));
        assert (!(closed_q[index] && u_slots.pending_q[index]));
        assert (!(u_slots.close_valid_q && u_slots.close_q.slot == SLOT_W'(index))
                || !(closed_q[index] || u_slots.pending_q[index]));
        assert (!u_slots.pending_q[index] || u_slots.state_q[index] == SLOT_CLOSED);
        assert (u_slots.state_q[index] != SLOT_FILLING
                || (u_slots.target_valid_q && u_slots.target_slot_q == SLOT_W'(index)));
        assert (u_slots.state_q[index] != SLOT_ENDED || !u_slots.pending_q[index]);
      end
      for (int stage = 0; stage < DECISION_STAGES; stage++) begin
        assert (!u_zs.decision_valid_q[stage]
                || u_slots.state_q[u_zs.decision_q[stage].slot] == SLOT_FILLING
                || u_slots.state_q[u_zs.decision_q[stage].slot] == SLOT_ENDED);
      end
    end
  end

endmodule
