module gt_l1b_events
  import gt_pkg::*;
  import gt_l1b_pkg::*;
#(
    // a power of two, the pointers wrap
    parameter  int unsigned FIFO_DEPTH     = L1A_FIFO_DEPTH,
    localparam int unsigned FifoEntryAddrW = $clog2(FIFO_DEPTH)
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  gt_timing_t                              tcd_timing,
    input  gt_throttle_e                            tcd_throttle,
    // calibration crossing, and the outcome of its L1A
    input  gt_cal_mark_t                            cal_l1b_mark,
    output gt_cal_outcome_t                         l1b_cal_outcome,
    // decoded record of the crossing in progress
    input  gt_l1b_lookup_t                          lbuf_events_lookup,
    input  logic                                    lbuf_events_lookup_valid,
    input  logic                                    lbuf_events_lookup_new,
    // slot ring
    output logic                                    events_slots_flush,
    output logic                                    events_slots_alloc,
    output logic            [     EVENT_W-1:0]      events_slots_event_number,
    output logic                                    events_slots_calibration,
    input  logic                                    slots_events_free,
    input  logic            [      SLOT_W-1:0]      slots_events_slot,
    output logic                                    events_slots_flags_valid,
    output logic            [      SLOT_W-1:0]      events_slots_flags_slot,
    output logic            [  NUM_TOWERS-1:0][1:0] events_slots_flags,
    // run queue
    output logic                                    events_runs_flush,
    output logic                                    events_runs_close,
    output logic                                    events_runs_append,
    output logic            [     EVENT_W-1:0]      events_runs_event_number,
    output logic                                    events_runs_consume,
    output logic                                    events_runs_consume_own,
    output logic            [     EVENT_W-1:0]      events_runs_consume_number,
    input  logic                                    runs_events_valid,
    input  logic                                    runs_events_flushed,
    input  logic                                    runs_events_renumbered,
    input  logic            [     EVENT_W-1:0]      runs_events_first,
    input  logic                                    runs_events_merge,
    input  logic                                    runs_events_next_valid,
    input  logic                                    runs_events_next_flushed,
    input  logic                                    runs_events_next_merged,
    input  logic            [     EVENT_W-1:0]      runs_events_next_first,
    // descriptors in output order
    output gt_frag_desc_t                           l1b_evb_desc,
    output logic                                    l1b_evb_desc_valid,
    input  logic                                    evb_l1b_desc_pop,
    // throttle and counters
    output logic            [FifoEntryAddrW:0]      l1b_tcd_fifo_count,
    output logic                                    l1b_tcd_lost,
    output gt_l1b_events_t                          l1b_csr_events,
    output logic            [     EVENT_W-1:0]      l1b_csr_next_event
);

  localparam int unsigned FifoCountW = FifoEntryAddrW + 1;
  localparam int unsigned PendingCountW = PENDING_PTR_W + 1;
  localparam int unsigned OwedW = 4;
  localparam int unsigned DescW = $bits(gt_frag_desc_t);
  localparam int unsigned AheadDepth = 2;

  typedef logic [OwedW-1:0] owed_t;

  logic unused_inputs;
  logic unused_head;

  // event numbering
  logic [EVENT_W-1:0] next_event_q;
  logic lost_q;

  logic l1a;
  logic flush;
  logic ecr_apply;
  logic [EVENT_W-1:0] l1a_number;
  logic throttle_open;
  logic l1a_lost;
  logic l1a_normal;
  logic l1a_accept;
  gt_cal_mark_t l1a_cal;

  // L1A FIFO
  logic [FifoEntryAddrW-1:0] write_ptr_q;
  logic [FifoEntryAddrW-1:0] commit_ptr_q;
  logic [FifoEntryAddrW-1:0] read_ptr_q;
  logic [FifoCountW-1:0] fifo_count_q;
  logic [FifoCountW-1:0] fifo_count_next;
  logic [FifoCountW-1:0] fifo_committed;
  logic fifo_full;
  logic fetch;
  logic [FifoEntryAddrW-1:0] fifo_addr;
  logic fifo_pop;

  // L1As waiting for their record
  gt_l1b_pending_t [PENDING_DEPTH-1:0] pending_q;
  logic [PENDING_DEPTH-1:0] pending_seen_q;
  logic [PENDING_PTR_W-1:0] pending_head_q;
  logic [PENDING_PTR_W-1:0] pending_tail_q;
  logic [PENDING_PTR_W-1:0] pending_push_index;
  logic [PendingCountW-1:0] pending_count_q;
  gt_l1b_pending_t pending_head;
  logic pending_full;
  logic [PENDING_DEPTH-1:0][XING_W-1:0] lookup_distance;
  logic [PENDING_DEPTH-1:0] lookup_before;
  logic pending_match;
  logic pending_missed;
  logic commit;

  gt_l1b_lookup_t commit_lookup;
  gt_frag_desc_t commit_desc;
  logic [DescW-1:0] fifo_rdata;
  gt_frag_desc_t fifo_desc;

  // read-ahead stage, two registers after the held head and a read in flight
  logic fetched_q;
  logic [1:0] ahead_loaded_q;
  gt_frag_desc_t [AheadDepth-1:0] ahead_q;
  logic [1:0] ahead_count;
  logic [FifoEntryAddrW-1:0] ahead_offset;
  logic ahead_take;
  logic ahead_capture;
  logic [1:0] ahead_kept;
  gt_frag_desc_t ahead_first;

  // head of this cycle, head of the next and the output register
  logic show_flushed;
  logic show_fifo;
  logic next_own;
  logic next_own_ready;
  gt_frag_desc_t next_own_desc;
  gt_frag_desc_t next_desc;
  logic next_valid;
  logic desc_pop;
  gt_frag_desc_t desc_q;
  logic desc_valid_q;
  logic head_held_q;

  // counter pulses
  owed_t single_owed_q;
  owed_t double_owed_q;
  owed_t stale_owed_q;

  assign unused_inputs = ^{
    tcd_timing.running,
    tcd_timing.xing_start,
    tcd_timing.phase,
    tcd_timing.bc0,
    commit_lookup.xing
  };

  // the run queue head of this cycle is read only by the checker
  assign unused_head = ^{runs_events_valid, runs_events_renumbered, runs_events_first};

  // classification, resync and ECR first
  assign l1a = tcd_timing.l1a;
  assign flush = tcd_timing.resync;
  assign ecr_apply = tcd_timing.ecr && (flush || !lost_q);
  assign l1a_number = (flush || ecr_apply) ? '0 : next_event_q;

  assign fifo_full = !flush && (fifo_count_q == FifoCountW'(FIFO_DEPTH));
  assign pending_full = !flush && (pending_count_q == PendingCountW'(PENDING_DEPTH));
  assign throttle_open = flush || (tcd_throttle == THROTTLE_READY)
      || (tcd_throttle == THROTTLE_WARNING);

  assign l1a_lost = l1a && ((lost_q && !flush) || fifo_full || pending_full);
  assign l1a_accept = l1a && !l1a_lost;
  assign l1a_normal = l1a_accept && throttle_open && slots_events_free;
  assign l1a_cal = cal_l1b_mark.calibration ? cal_l1b_mark : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_event_q <= '0;
    end else if (l1a || flush || ecr_apply) begin
      next_event_q <= l1a ? l1a_number + 1'b1 : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q <= 1'b0;
    end else if (flush || l1a_lost) begin
      lost_q <= l1a_lost;
    end
  end

  // slot allocation
  assign events_slots_flush = flush;
  assign events_slots_alloc = l1a_normal;
  assign events_slots_event_number = l1a_number;
  assign events_slots_calibration = cal_l1b_mark.calibration;

  // run queue, every L1A in output order
  assign events_runs_flush = flush;
  assign events_runs_close = ecr_apply;
  assign events_runs_append = l1a;
  assign events_runs_event_number = l1a_number;

  // pending L1As
  assign pending_push_index = flush ? '0 : pending_tail_q;
  assign pending_head = pending_q[pending_head_q];
  assign pending_match = lbuf_events_lookup_valid && (lbuf_events_lookup.xing == pending_head.xing);
  assign pending_missed = pending_seen_q[pending_head_q] && !pending_match;
  assign commit = !flush && (pending_count_q != '0) && (pending_match || pending_missed);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_head_q  <= '0;
      pending_tail_q  <= '0;
      pending_count_q <= '0;
    end else if (flush) begin
      pending_head_q  <= '0;
      pending_tail_q  <= PENDING_PTR_W'(l1a_accept);
      pending_count_q <= PendingCountW'(l1a_accept);
    end else begin
      if (commit) begin
        pending_head_q <= pending_head_q + 1'b1;
      end
      if (l1a_accept) begin
        pending_tail_q <= pending_tail_q + 1'b1;
      end
      if (commit || l1a_accept) begin
        pending_count_q <= pending_count_q + PendingCountW'(l1a_accept) - PendingCountW'(commit);
      end
    end
  end

  // A resync can cut a crossing after its lookup has started, and that
  // lookup then arrives after the L1A of the new crossing. A lookup of an
  // earlier crossing is therefore not taken as this entry's missed record.
  always_comb begin
    for (int entry = 0; entry < PENDING_DEPTH; entry++) begin
      lookup_distance[entry] = lbuf_events_lookup.xing - pending_q[entry].xing;
      lookup_before[entry]   = lookup_distance[entry][XING_W-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_seen_q <= '0;
    end else begin
      for (int entry = 0; entry < PENDING_DEPTH; entry++) begin
        if (l1a_accept && (pending_push_index == PENDING_PTR_W'(entry))) begin
          pending_seen_q[entry] <= 1'b0;
        end else if (lbuf_events_lookup_new && !lookup_before[entry]) begin
          pending_seen_q[entry] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (l1a_accept) begin
      pending_q[pending_push_index] <= '{
          xing: tcd_timing.xing,
          event_type: l1a_normal ? EVENT_NORMAL : EVENT_EMPTY,
          event_number: l1a_number,
          bunch: tcd_timing.bunch,
          orbit: tcd_timing.orbit,
          slot: l1a_normal ? slots_events_slot : '0,
          cal: l1a_cal
      };
    end
  end

  // A record whose crossing was never read (the crossing was cut short) is
  // committed with every part stale rather than waiting forever.
  always_comb begin
    commit_lookup = lbuf_events_lookup;
    if (!pending_match) begin
      commit_lookup = '0;
      commit_lookup.prim_status.stale = 1'b1;
      commit_lookup.flag_status.stale = 1'b1;
      commit_lookup.cand_status.stale = 1'b1;
      commit_lookup.record.prim_bad = 1'b1;
      commit_lookup.record.flag_bad = 1'b1;
      commit_lookup.record.cand_bad = 1'b1;
      commit_lookup.record.flag = {NUM_TOWERS{FLAG_FORCED}};
    end
  end

  always_comb begin
    commit_desc              = '0;
    commit_desc.event_type   = pending_head.event_type;
    commit_desc.event_number = pending_head.event_number;
    commit_desc.bunch        = pending_head.bunch;
    commit_desc.orbit        = pending_head.orbit;
    commit_desc.slot         = pending_head.slot;
    commit_desc.cal          = pending_head.cal;
    commit_desc.record       = commit_lookup.record;
  end

  assign events_slots_flags_valid = commit && (pending_head.event_type == EVENT_NORMAL);
  assign events_slots_flags_slot = pending_head.slot;
  assign events_slots_flags = commit_lookup.record.flag;

  // FIFO records, written in L1A order. The read-ahead stage holds up to two
  // committed entries after the head held in the register (from the head
  // when none is held), counting a read in flight, so a commit write that
  // takes the RAM port for a cycle never leaves the entry after a popped one
  // unread.
  assign fifo_committed = fifo_count_q - FifoCountW'(pending_count_q);
  assign ahead_count = ahead_loaded_q + 2'(fetched_q);
  assign ahead_offset = FifoEntryAddrW'(head_held_q) + FifoEntryAddrW'(ahead_count);
  assign fetch = !flush && !commit && ((ahead_count != 2'(AheadDepth)) || ahead_take)
      && (fifo_committed > FifoCountW'(head_held_q) + FifoCountW'(ahead_count));

  always_comb begin
    fifo_addr = read_ptr_q + ahead_offset;
    if (commit) begin
      fifo_addr = commit_ptr_q;
    end
  end

  gt_ram_sp #(
      .WIDTH      (DescW),
      .DEPTH      (FIFO_DEPTH),
      .MACRO_DEPTH(FIFO_MACRO_DEPTH),
      .MACRO_WIDTH(FIFO_MACRO_WIDTH)
  ) u_fifo_ram (
      .clk  (clk),
      .ce   (commit || fetch),
      .we   (commit),
      .addr (fifo_addr),
      .wdata(commit_desc),
      .rdata(fifo_rdata)
  );

  assign fifo_desc = gt_frag_desc_t'(fifo_rdata);

  // head of this cycle, whose own entry is shown or in the read-ahead stage
  assign show_flushed = runs_events_flushed || flush;
  assign show_fifo = !show_flushed && (fifo_count_q != '0);

  // The register holds the head of its own cycle, formed from the run queue
  // and L1A FIFO state after this cycle's commands. A pop therefore shows the
  // next fragment in the following cycle. A resync of this cycle still shows
  // in the register one cycle late, and the event builder takes no
  // descriptor in a resync cycle.
  assign fifo_count_next = flush ? FifoCountW'(l1a_accept)
      : fifo_count_q + FifoCountW'(l1a_accept) - FifoCountW'(fifo_pop);
  assign next_own = !runs_events_next_flushed && (fifo_count_next != '0);
  assign next_own_ready = !flush && ((fifo_pop || !head_held_q) ? (ahead_loaded_q != '0) : 1'b1);
  assign next_own_desc = (fifo_pop || !head_held_q) ? ahead_first : desc_q;
  assign next_valid = runs_events_next_valid && (!next_own || next_own_ready);

  always_comb begin
    next_desc = '0;
    if (next_own) begin
      next_desc = next_own_desc;
    end else begin
      next_desc.event_type   = runs_events_next_flushed ? EVENT_FLUSHED : EVENT_LOST;
      next_desc.event_number = runs_events_next_first;
    end
    next_desc.renumbered = runs_events_next_merged;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_valid_q <= 1'b0;
    end else begin
      desc_valid_q <= next_valid;
    end
  end

  // The head entry is held in the register from its take to its pop. A
  // flag of its own keeps the read-ahead offset apart from the valid bit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_held_q <= 1'b0;
    end else if (flush || ahead_take || fifo_pop) begin
      head_held_q <= !flush && ahead_take;
    end
  end

  always_ff @(posedge clk) begin
    if (next_valid) begin
      desc_q <= next_desc;
    end
  end

  assign l1b_evb_desc = desc_q;
  assign l1b_evb_desc_valid = desc_valid_q;

  // The output handler pops only the registered descriptor, which is the
  // head of this cycle.
  assign desc_pop = evb_l1b_desc_pop;
  assign fifo_pop = desc_pop && show_fifo;
  assign events_runs_consume = desc_pop;
  assign events_runs_consume_own = fifo_pop;
  assign events_runs_consume_number = desc_q.event_number;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q  <= '0;
      commit_ptr_q <= '0;
      read_ptr_q   <= '0;
      fifo_count_q <= '0;
    end else begin
      if (l1a_accept) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (flush || l1a_accept || fifo_pop) begin
        fifo_count_q <= fifo_count_next;
      end
      if (flush) begin
        commit_ptr_q <= write_ptr_q;
        read_ptr_q   <= write_ptr_q;
      end else begin
        if (commit) begin
          commit_ptr_q <= commit_ptr_q + 1'b1;
        end
        if (fifo_pop) begin
          read_ptr_q <= read_ptr_q + 1'b1;
        end
      end
    end
  end

  // Read-ahead stage. The RAM gives read data only in the cycle after the
  // read, so every read is taken into the registers in that cycle, behind
  // the entries already there. The oldest entry is always in the first one.
  assign ahead_first = ahead_q[0];
  assign ahead_take = next_valid && next_own && (fifo_pop || !head_held_q);
  assign ahead_capture = fetched_q && !flush;
  assign ahead_kept = ahead_loaded_q - 2'(ahead_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetched_q <= 1'b0;
    end else begin
      fetched_q <= fetch;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_loaded_q <= '0;
    end else if (flush) begin
      ahead_loaded_q <= '0;
    end else if (ahead_take || ahead_capture) begin
      ahead_loaded_q <= ahead_kept + 2'(ahead_capture);
    end
  end

  always_ff @(posedge clk) begin
    if (ahead_take && (ahead_loaded_q == 2'(AheadDepth))) begin
      ahead_q[0] <= ahead_q[1];
    end else if (ahead_capture && (ahead_kept == 2'd0)) begin
      ahead_q[0] <= fifo_desc;
    end
  end

  always_ff @(posedge clk) begin
    if (ahead_capture && (ahead_kept == 2'd1)) begin
      ahead_q[1] <= fifo_desc;
    end
  end

  // Counter pulses owed, one paid per cycle. The count saturates, which only
  // an L1A in every cycle with errors in every word could reach.
  function automatic owed_t owed_next(owed_t owed, logic [WORD_COUNT_W-1:0] prim,
                                      logic [WORD_COUNT_W-1:0] flag, logic [WORD_COUNT_W-1:0] cand);
    logic [OwedW+1:0] sum;
    sum = (OwedW + 2)'(owed) + (OwedW + 2)'(prim) + (OwedW + 2)'(flag) + (OwedW + 2)'(cand)
        - (OwedW + 2)'(owed != '0);
    return sum > (OwedW + 2)'({OwedW{1'b1}}) ? {OwedW{1'b1}} : OwedW'(sum);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      single_owed_q <= '0;
      double_owed_q <= '0;
      stale_owed_q  <= '0;
    end else begin
      if (commit || (single_owed_q != '0)) begin
        single_owed_q <= owed_next(
            single_owed_q,
            commit ? commit_lookup.prim_status.corrected_words : '0,
            commit ? commit_lookup.flag_status.corrected_words : '0,
            commit ? commit_lookup.cand_status.corrected_words : '0
        );
      end
      if (commit || (double_owed_q != '0)) begin
        double_owed_q <= owed_next(
            double_owed_q,
            WORD_COUNT_W'(commit && commit_lookup.prim_status.double_error),
            WORD_COUNT_W'(commit && commit_lookup.flag_status.double_error),
            WORD_COUNT_W'(commit && commit_lookup.cand_status.double_error)
        );
      end
      if (commit || (stale_owed_q != '0)) begin
        stale_owed_q <= owed_next(
            stale_owed_q,
            WORD_COUNT_W'(commit && commit_lookup.prim_status.stale),
            WORD_COUNT_W'(commit && commit_lookup.flag_status.stale),
            WORD_COUNT_W'(commit && commit_lookup.cand_status.stale)
        );
      end
    end
  end

  // A marked L1A is refused when it becomes an empty or a lost event.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1b_cal_outcome <= '0;
    end else begin
      l1b_cal_outcome.valid   <= l1a && cal_l1b_mark.calibration;
      l1b_cal_outcome.refused <= l1a && cal_l1b_mark.calibration && !l1a_normal;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1b_csr_events <= '0;
      l1b_tcd_lost   <= 1'b0;
    end else begin
      l1b_csr_events.ecc_single  <= single_owed_q != '0;
      l1b_csr_events.ecc_double  <= double_owed_q != '0;
      l1b_csr_events.stale       <= stale_owed_q != '0;
      l1b_csr_events.empty_event <= l1a_accept && !l1a_normal;
      l1b_csr_events.lost_event  <= l1a_lost;
      l1b_csr_events.run_merge   <= runs_events_merge;
      l1b_tcd_lost               <= l1a_lost;
    end
  end

  assign l1b_tcd_fifo_count = fifo_count_q;
  assign l1b_csr_next_event = next_event_q;

endmodule
