module gt_l1b_order_fv
  import gt_pkg::*;
  import gt_l1b_pkg::*;
#(
    // 0 follows one L1A to its descriptor, 1 checks the classes of every L1A
    parameter  int unsigned CHECK           = 0,
    parameter  int unsigned FIFO_DEPTH      = L1A_FIFO_DEPTH,
    parameter  int unsigned RUN_QUEUE_DEPTH = RUN_DEPTH,
    localparam int unsigned FifoEntryAddrW  = $clog2(FIFO_DEPTH)
) (
    input logic                              clk,
    // timing receiver and configuration
    input logic             [      FC_W-1:0] fc_cmd,
    input logic                              fc_strobe,
    input gt_timing_cfg_t                    timing_cfg,
    input gt_throttle_cfg_t                  throttle_cfg,
    input logic             [LB_INDEX_W-1:0] latency,
    input gt_inject_t                        inject,
    // throttle inputs of the slot ring and the event builder
    input logic             [      SLOT_W:0] open_slots,
    input logic             [ BLOCK_PTR_W:0] occupancy,
    // trigger path records
    input gt_prim_t                          prim,
    input logic                              prim_valid,
    input gt_sums_t                          sums,
    input logic                              sums_valid,
    input gt_srflags_t                       srflags,
    input logic                              srflags_valid,
    input gt_candidates_t                    cand,
    input logic                              cand_valid,
    input gt_met_t                           met,
    input logic                              met_valid,
    // slot ring
    input logic                              slots_free,
    input logic             [    SLOT_W-1:0] slot,
    // calibration crossing
    input gt_cal_mark_t                      cal_mark,
    // output handler
    input logic                              desc_pop,
    // choice of the tracked L1A
    input logic                              pick
);

  localparam int unsigned OutW = EVENT_W + 2;
  localparam int unsigned FifoCountW = FifoEntryAddrW + 1;
  localparam int unsigned PendingCountW = PENDING_PTR_W + 1;

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;
  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  // timing unit, with free fast commands
  gt_timing_t timing;
  gt_throttle_e throttle;
  gt_throttle_e throttle_next;
  logic apply;
  logic running;
  logic synced;
  gt_oos_cause_t oos_cause;
  logic [FifoEntryAddrW:0] fifo_count;
  logic lost;
  logic runs_full;

  gt_tcd u_tcd (
      .clk                 (clk),
      .rst_n               (rst_n),
      .fc_tcd_cmd          (fc_cmd),
      .fc_tcd_strobe       (fc_strobe),
      .csr_tcd_timing_cfg  (timing_cfg),
      .csr_tcd_throttle_cfg(throttle_cfg),
      .l1b_tcd_open_slots  (open_slots),
      .l1b_tcd_fifo_count  ((L1A_FIFO_PTR_W + 1)'(fifo_count)),
      .l1b_tcd_lost        (lost),
      .l1b_tcd_runs_full   (runs_full),
      .evb_tcd_occupancy   (occupancy),
      .tcd_timing          (timing),
      .tcd_throttle        (throttle),
      .tcd_throttle_next   (throttle_next),
      .tcd_csr_apply       (apply),
      .tcd_csr_running     (running),
      .tcd_csr_synced      (synced),
      .tcd_csr_oos_cause   (oos_cause)
  );

  // latency buffer, for the lookup of each crossing's record
  logic inject_done;
  gt_l1b_lookup_t lookup;
  logic lookup_valid;
  logic lookup_new;

  gt_l1b_lbuf u_lbuf (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .tcd_timing              (timing),
      .csr_lbuf_latency        (latency),
      .csr_inject              (inject),
      .lbuf_csr_inject_done    (inject_done),
      .tpg_l1b_prim            (prim),
      .tpg_l1b_valid           (prim_valid),
      .tet_l1b_sums            (sums),
      .tet_l1b_valid           (sums_valid),
      .srp_l1b_flags           (srflags),
      .srp_l1b_valid           (srflags_valid),
      .clu_l1b_cand            (cand),
      .clu_l1b_valid           (cand_valid),
      .met_l1b_sums            (met),
      .met_l1b_valid           (met_valid),
      .lbuf_events_lookup      (lookup),
      .lbuf_events_lookup_valid(lookup_valid),
      .lbuf_events_lookup_new  (lookup_new)
  );

  logic                                  slots_flush;
  logic                                  slots_alloc;
  logic            [   EVENT_W-1:0]      slots_event_number;
  logic                                  flags_valid;
  logic            [    SLOT_W-1:0]      flags_slot;
  logic            [NUM_TOWERS-1:0][1:0] flags;
  logic                                  runs_flush;
  logic                                  runs_close;
  logic                                  runs_append;
  logic            [   EVENT_W-1:0]      runs_event_number;
  logic                                  runs_consume;
  logic                                  runs_consume_own;
  logic            [   EVENT_W-1:0]      runs_consume_number;
  logic                                  runs_valid;
  logic                                  runs_flushed;
  logic                                  runs_renumbered;
  logic            [   EVENT_W-1:0]      runs_first;
  logic                                  runs_merge;
  logic                                  runs_next_valid;
  logic                                  runs_next_flushed;
  logic                                  runs_next_merged;
  logic            [   EVENT_W-1:0]      runs_next_first;
  logic                                  slots_calibration;
  gt_cal_outcome_t                       cal_outcome;
  gt_frag_desc_t                         desc;
  logic                                  desc_valid;
  gt_l1b_events_t                        csr_events;
  logic            [   EVENT_W-1:0]      next_event;

  gt_l1b_events #(
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_events (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .tcd_timing                (timing),
      .tcd_throttle              (throttle),
      .cal_l1b_mark              (cal_mark),
      .l1b_cal_outcome           (cal_outcome),
      .lbuf_events_lookup        (lookup),
      .lbuf_events_lookup_valid  (lookup_valid),
      .lbuf_events_lookup_new    (lookup_new),
      .events_slots_flush        (slots_flush),
      .events_slots_alloc        (slots_alloc),
      .events_slots_event_number (slots_event_number),
      .events_slots_calibration  (slots_calibration),
      .slots_events_free         (slots_free),
      .slots_events_slot         (slot),
      .events_slots_flags_valid  (flags_valid),
      .events_slots_flags_slot   (flags_slot),
      .events_slots_flags        (flags),
      .events_runs_flush         (runs_flush),
      .events_runs_close         (runs_close),
      .events_runs_append        (runs_append),
      .events_runs_event_number  (runs_event_number),
      .events_runs_consume       (runs_consume),
      .events_runs_consume_own   (runs_consume_own),
      .events_runs_consume_number(runs_consume_number),
      .runs_events_valid         (runs_valid),
      .runs_events_flushed       (runs_flushed),
      .runs_events_renumbered    (runs_renumbered),
      .runs_events_first         (runs_first),
      .runs_events_merge         (runs_merge),
      .runs_events_next_valid    (runs_next_valid),
      .runs_events_next_flushed  (runs_next_flushed),
      .runs_events_next_merged   (runs_next_merged),
      .runs_events_next_first    (runs_next_first),
      .l1b_evb_desc              (desc),
      .l1b_evb_desc_valid        (desc_valid),
      .evb_l1b_desc_pop          (desc_pop),
      .l1b_tcd_fifo_count        (fifo_count),
      .l1b_tcd_lost              (lost),
      .l1b_csr_events            (csr_events),
      .l1b_csr_next_event        (next_event)
  );

  gt_l1b_runs #(
      .RUN_QUEUE_DEPTH(RUN_QUEUE_DEPTH)
  ) u_runs (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .events_runs_flush         (runs_flush),
      .events_runs_close         (runs_close),
      .events_runs_consume       (runs_consume),
      .events_runs_consume_own   (runs_consume_own),
      .events_runs_consume_number(runs_consume_number),
      .events_runs_append        (runs_append),
      .events_runs_event_number  (runs_event_number),
      .runs_events_valid         (runs_valid),
      .runs_events_flushed       (runs_flushed),
      .runs_events_renumbered    (runs_renumbered),
      .runs_events_first         (runs_first),
      .runs_events_merge         (runs_merge),
      .runs_events_next_valid    (runs_next_valid),
      .runs_events_next_flushed  (runs_next_flushed),
      .runs_events_next_merged   (runs_next_merged),
      .runs_events_next_first    (runs_next_first),
      .runs_tcd_full             (runs_full)
  );

  // The output handler pops only a shown descriptor. The registered
  // descriptor is the head of its own cycle. The bounded order check and the
  // checker in every simulation assert it, while the induction of the class
  // check would have to count the L1As of every run to see it, so there it
  // is assumed.
  logic head_valid;

  assign head_valid = runs_valid && (!u_events.show_fifo || u_events.head_held_q);

  always @(posedge clk) begin
    if (rst_n) begin
      assume (!desc_pop || desc_valid);
      if (CHECK == 1) begin
        assume (!desc_valid || head_valid);
      end
    end
  end

  // Event numbers, loss and classes as the specification gives them. An L1A
  // away from a crossing start comes from a misplaced strobe, which raises
  // out-of-sync, so it is never normal. The loss of an L1A shows on the lost
  // port in the next cycle, so the count of L1A FIFO entries and the write
  // index take that L1A one cycle late.
  logic l1a;
  logic resync;
  logic ecr;
  logic misplaced;
  logic [EVENT_W-1:0] next_q;
  logic [EVENT_W-1:0] number;
  logic lost_state_q;
  logic lost_state;
  logic resync_q;
  logic l1a_q;
  logic ecr_apply;
  logic accepted;
  logic loses;
  logic normal;
  logic [FifoCountW-1:0] entries_q;
  logic [FifoCountW-1:0] entries;
  logic [FifoEntryAddrW-1:0] write_index_q;
  logic [FifoEntryAddrW-1:0] write_index;
  logic [OutW-1:0] pending_q;
  logic pop;
  logic fifo_pop;
  logic may_lose_q;

  assign l1a = timing.l1a;
  assign resync = timing.resync;
  assign ecr = timing.ecr;
  assign misplaced = l1a && !timing.xing_start;

  assign accepted = l1a_q && !lost;
  assign lost_state = lost || (lost_state_q && !resync_q);
  assign ecr_apply = ecr && (resync || !lost_state);
  assign number = (resync || ecr_apply) ? '0 : next_q;
  assign entries = entries_q + FifoCountW'(accepted);
  assign write_index = write_index_q + FifoEntryAddrW'(accepted);
  assign loses = !resync && (lost_state || entries == FifoCountW'(FIFO_DEPTH));
  assign normal = !misplaced && (resync || throttle == THROTTLE_READY
                                 || throttle == THROTTLE_WARNING) && slots_free;
  assign pop = desc_pop && desc_valid;

  // A pop frees an L1A FIFO entry when the head of its cycle is one, unless a
  // resync of the same cycle drops the whole FIFO.
  assign fifo_pop = pop && u_events.show_fifo;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_q        <= '0;
      lost_state_q  <= 1'b0;
      resync_q      <= 1'b0;
      l1a_q         <= 1'b0;
      may_lose_q    <= 1'b0;
      entries_q     <= '0;
      write_index_q <= '0;
      pending_q     <= '0;
    end else begin
      if (l1a || resync || ecr_apply) begin
        next_q <= l1a ? number + 1'b1 : '0;
      end
      lost_state_q  <= lost_state;
      resync_q      <= resync;
      l1a_q         <= l1a;
      may_lose_q    <= loses;
      entries_q     <= resync ? '0 : entries - FifoCountW'(fifo_pop);
      write_index_q <= write_index;
      pending_q     <= pending_q + OutW'(l1a) - OutW'(pop);
    end
  end

  // one tracked L1A, followed to its descriptor
  logic tracking_q;
  logic [OutW-1:0] ahead_q;
  logic [EVENT_W-1:0] tracked_number_q;
  logic tracked_normal_q;
  logic tracked_misplaced_q;
  logic tracked_flushed_q;
  logic tracked_new_q;
  logic tracked_lost_q;
  logic tracked_lost;
  logic [FifoEntryAddrW-1:0] tracked_index_q;
  logic tracked_pop;
  gt_event_type_e tracked_class;
  gt_event_type_e tracked_type;

  assign tracked_lost  = tracked_new_q ? lost : tracked_lost_q;
  assign tracked_pop   = tracking_q && pop && ahead_q == '0;

  assign tracked_class = tracked_normal_q ? EVENT_NORMAL : EVENT_EMPTY;

  // The descriptor is registered, so one popped in a resync cycle was shown
  // before the resync and keeps its type.
  always_comb begin
    if (tracked_flushed_q) begin
      tracked_type = EVENT_FLUSHED;
    end else if (tracked_lost) begin
      tracked_type = EVENT_LOST;
    end else begin
      tracked_type = tracked_class;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking_q    <= 1'b0;
      tracked_new_q <= 1'b0;
    end else begin
      tracked_new_q <= 1'b0;
      if (!tracking_q && pick && l1a) begin
        tracking_q          <= 1'b1;
        tracked_new_q       <= 1'b1;
        ahead_q             <= pending_q - OutW'(pop);
        tracked_number_q    <= number;
        tracked_normal_q    <= normal;
        tracked_misplaced_q <= misplaced;
        tracked_flushed_q   <= 1'b0;
        tracked_index_q     <= write_index;
      end else if (tracking_q) begin
        tracked_lost_q <= tracked_lost;
        if (resync) begin
          tracked_flushed_q <= 1'b1;
        end
        if (tracked_pop) begin
          tracking_q <= 1'b0;
        end else if (pop) begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
    end
  end

  // Event number and type of every L1A FIFO entry, for the lemmas. The
  // order check reads the RAM in its flop form, whose read data is free in
  // every cycle but the one after a read. The class check has the 64-entry
  // FIFO, which takes the macro form, so its RAM output is cut and gets
  // these two fields of the word read in the cycle after a read only.
  logic ram_write;
  logic ram_read;
  logic ram_read_q;
  logic [FifoEntryAddrW-1:0] ram_addr;
  gt_frag_desc_t ram_wdata;
  gt_frag_desc_t ram_rdata;
  logic [EVENT_W-1:0] stored_number_q[FIFO_DEPTH];
  gt_event_type_e stored_type_q[FIFO_DEPTH];
  logic [FifoEntryAddrW-1:0] read_addr_q;
  logic [FifoEntryAddrW-1:0] ahead_index;

  assign ram_write = u_events.commit;
  assign ram_read  = u_events.fetch && !u_events.commit;
  assign ram_addr  = u_events.fifo_addr;
  assign ram_wdata = u_events.commit_desc;
  assign ram_rdata = gt_frag_desc_t'(u_events.fifo_rdata);
  assign ahead_index = u_events.read_ptr_q + FifoEntryAddrW'(u_events.head_held_q);

  always_ff @(posedge clk) begin
    if (ram_write) begin
      stored_number_q[ram_addr] <= ram_wdata.event_number;
      stored_type_q[ram_addr]   <= ram_wdata.event_type;
    end
    if (ram_read) begin
      read_addr_q <= ram_addr;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ram_read_q <= 1'b0;
    end else begin
      ram_read_q <= ram_read;
    end
  end

  if (CHECK == 1) begin : g_ram_model
    always @(posedge clk) begin
      if (rst_n && ram_read_q) begin
        assume (ram_rdata.event_number == stored_number_q[read_addr_q]);
        assume (ram_rdata.event_type == stored_type_q[read_addr_q]);
      end
    end
  end

  if (CHECK == 0) begin : g_order
    always @(posedge clk) begin
      if (rst_n) begin
        // no descriptor without a pending L1A, and the registered one still at the head
        assert (!desc_valid || pending_q != '0);
        assert (!desc_valid || head_valid);
        // the tracked L1A gives exactly its descriptor, in its place and with its number
        assert (!tracked_pop || desc.event_type == tracked_type);
        assert (!tracked_pop || runs_renumbered || desc.event_number == tracked_number_q);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (tracked_pop && tracked_type == EVENT_FLUSHED && tracked_number_q == 24'd1);
      cover (tracked_pop && tracked_type == EVENT_NORMAL);
      cover (tracked_pop && tracked_type == EVENT_EMPTY && ecr_apply);
      cover (tracked_pop && tracked_type == EVENT_EMPTY && tracked_misplaced_q);
      // three L1As waiting for their record, or as many as a small FIFO holds beside a new one
      cover (misplaced && !loses
             && u_events.pending_count_q == PendingCountW'((FIFO_DEPTH > 3) ? 3 : FIFO_DEPTH - 1));
      cover (runs_full);
      cover (runs_merge);
      cover (fifo_count == FifoCountW'(FIFO_DEPTH));
      cover (l1a && loses && !lost_state);
      cover (tracked_pop && tracked_type == EVENT_LOST);
      cover (l1a && loses && runs_full);
    end
  end

  // calibration outcome, one pulse for each marked L1A, refused unless normal
  logic marked_q;
  logic marked_normal_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marked_q        <= 1'b0;
      marked_normal_q <= 1'b0;
    end else begin
      marked_q        <= l1a && cal_mark.calibration;
      marked_normal_q <= l1a && cal_mark.calibration && !loses && normal;
    end
  end

  if (CHECK == 1) begin : g_classes
    always @(posedge clk) begin
      if (rst_n) begin
        assert (cal_outcome.valid == marked_q);
        assert (cal_outcome.refused == (marked_q && !marked_normal_q));
        assert (slots_calibration == cal_mark.calibration);
        // an L1A is lost exactly when the L1A FIFO is full or an earlier one was lost
        assert (!l1a_q || lost == may_lose_q);
        assert (l1a_q || !lost);
        // normal events, and only they, take a slot, and a misplaced L1A never does
        assert (slots_alloc == (l1a && !loses && normal));
        assert (fifo_count == entries);
      end
    end
  end

  // timing, record lookup and pending L1A state named by the lemmas
  logic [PHASE_W-1:0] phase;
  logic [XING_W-1:0] xing;
  logic [PENDING_PTR_W-1:0] pending_head;
  logic [PendingCountW-1:0] pending_count;
  logic [PENDING_DEPTH-1:0] pending_held;
  logic [PENDING_DEPTH-1:0] pending_current;
  logic [PendingCountW-1:0] current_count;
  logic [PendingCountW-1:0] older_count;
  logic looked_up;

  assign phase = u_tcd.phase_q;
  assign xing = timing.xing;
  assign pending_head = u_events.pending_head_q;
  assign pending_count = u_events.pending_count_q;
  assign looked_up = lookup_valid && lookup.xing == xing;

  always_comb begin
    current_count = '0;
    older_count   = '0;
    for (int entry = 0; entry < PENDING_DEPTH; entry++) begin
      pending_held[entry] = PendingCountW'(PENDING_PTR_W'(PENDING_PTR_W'(entry) - pending_head))
          < pending_count;
      pending_current[entry] = u_events.pending_q[entry].xing == xing;
      if (pending_held[entry] && pending_current[entry]) begin
        current_count = current_count + 1'b1;
      end
      if (pending_held[entry] && !pending_current[entry]) begin
        older_count = older_count + 1'b1;
      end
    end
  end

  // Lemmas for k-induction. A crossing lasts eight cycles unless a resync
  // cuts it short, and its record is read in its second cycle and looked up
  // in its fourth. L1As of the crossing wait for that lookup, and those of
  // the crossing before match the lookup still held, so at most three L1As
  // wait at once.
  if (CHECK == 1) begin : g_lemmas
    always @(posedge clk) begin
      if (rst_n) begin
        // timing unit
        assert (u_tcd.running_q || (phase == '0 && !timing.xing_start && !l1a && !resync));
        assert (!u_tcd.running_q || timing.xing_start == (phase == PHASE_W'(1)));
        assert (!resync || timing.xing_start);
        assert (!misplaced || throttle == THROTTLE_OUT_OF_SYNC);
        // record read, decode and lookup
        assert (!(u_tcd.running_q && phase == PHASE_W'(2)) || u_lbuf.read_armed_q);
        assert (!(u_tcd.running_q && phase == PHASE_W'(3))
              || (u_lbuf.decode_q && u_lbuf.decode_xing_q == xing));
        assert (!(u_tcd.running_q && (phase == '0 || phase >= PHASE_W'(4))) || looked_up);
        assert (!u_lbuf.decode_q || phase == PHASE_W'(3) || resync);
        // pending L1As
        assert (u_tcd.running_q || (pending_count == '0 && u_events.fifo_count_q == '0));
        assert (pending_count <= PendingCountW'(PENDING_DEPTH - 1));
        assert (u_events.pending_tail_q == PENDING_PTR_W'(pending_head
                                                        + PENDING_PTR_W'(pending_count)));
        if (!resync) begin
          assert (!(phase >= PHASE_W'(1) && phase <= PHASE_W'(3))
                || (32'(current_count) < 32'(phase) && 32'(older_count) <= 32'(4 - phase)));
          for (int entry = 0; entry < PENDING_DEPTH; entry++) begin
            assert (!pending_held[entry] || pending_current[entry]
                  || (u_events.pending_q[entry].xing == XING_W'(xing - 1'b1)
                      && lookup_valid && lookup.xing == XING_W'(xing - 1'b1)));
          end
          // L1As of the crossing before come first
          for (int position = 0; position + 1 < PENDING_DEPTH; position++) begin
            assert (!(PendingCountW'(position + 1) < pending_count
                    && pending_current[PENDING_PTR_W'(pending_head + PENDING_PTR_W'(position))])
                  || pending_current[PENDING_PTR_W'(pending_head + PENDING_PTR_W'(position + 1))]);
          end
        end
        for (int entry = 0; entry < PENDING_DEPTH; entry++) begin
          assert (!pending_held[entry]
                || u_events.pending_q[entry].event_type == EVENT_NORMAL
                || u_events.pending_q[entry].event_type == EVENT_EMPTY);
        end
        // L1A FIFO
        assert (u_events.next_event_q == next_q);
        assert (u_events.lost_q == lost_state);
        assert (entries <= FifoCountW'(FIFO_DEPTH));
        assert (u_events.write_ptr_q == write_index);
        assert (32'(pending_count) <= 32'(u_events.fifo_count_q));
        assert (pending_count == PendingCountW'(FifoEntryAddrW'(u_events.write_ptr_q
                                                             - u_events.commit_ptr_q)));
        assert (u_events.write_ptr_q == FifoEntryAddrW'(u_events.read_ptr_q
                                                      + FifoEntryAddrW'(u_events.fifo_count_q)));
        assert (u_events.commit_ptr_q == FifoEntryAddrW'(u_events.read_ptr_q
              + FifoEntryAddrW'(u_events.fifo_count_q - FifoCountW'(pending_count))));
        assert (!u_events.head_held_q || u_events.fifo_count_q > FifoCountW'(pending_count));
        // read-ahead stage, the loaded registers in order and then the read in flight
        assert (u_events.ahead_count <= 2'd2);
        assert (u_events.fetched_q == ram_read_q);
        for (int position = 0; position < 2; position++) begin
          assert (!(2'(position) < u_events.ahead_loaded_q)
                || (u_events.fifo_committed > FifoCountW'(u_events.head_held_q) + FifoCountW'(position)
                    && u_events.ahead_q[position].event_number
                       == stored_number_q[FifoEntryAddrW'(ahead_index + FifoEntryAddrW'(position))]
                    && u_events.ahead_q[position].event_type
                       == stored_type_q[FifoEntryAddrW'(ahead_index + FifoEntryAddrW'(position))]));
        end
        assert (!u_events.fetched_q
              || (read_addr_q == FifoEntryAddrW'(ahead_index + FifoEntryAddrW'(u_events.ahead_loaded_q))
                  && u_events.fifo_committed > FifoCountW'(u_events.head_held_q)
                                               + FifoCountW'(u_events.ahead_loaded_q)));
        for (int index = 0; index < FIFO_DEPTH; index++) begin
          assert (!(FifoCountW'(FifoEntryAddrW'(FifoEntryAddrW'(index) - u_events.read_ptr_q))
                  < u_events.fifo_count_q - FifoCountW'(pending_count))
                || stored_type_q[index] == EVENT_NORMAL || stored_type_q[index] == EVENT_EMPTY);
        end
      end
    end
  end

endmodule
