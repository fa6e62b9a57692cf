module gt_l1b_order_fv
  import gt_pkg::*;
  import gt_l1b_pkg::*;
#(
    // 0 follows one L1A to its descriptor, 1 checks the classes of every L1A
    parameter int unsigned CHECK = 0
) (
    input logic                         clk,
    // fast commands, applied at crossing starts
    input logic                         l1a,
    input logic                         resync,
    input logic                         ecr,
    input logic           [ XING_W-1:0] xing,
    input logic           [BUNCH_W-1:0] bunch,
    input logic           [ORBIT_W-1:0] orbit,
    input logic                         crossing_start,
    input gt_throttle_e                 throttle,
    // latency buffer and slot ring
    input gt_l1b_lookup_t               lookup,
    input logic                         slots_free,
    input logic           [ SLOT_W-1:0] slot,
    // output handler
    input logic                         desc_pop,
    // choice of the tracked L1A
    input logic                         pick
);

  localparam int unsigned OutW = EVENT_W + 2;
  localparam int unsigned FifoCountW = L1A_FIFO_PTR_W + 1;
  localparam logic [PHASE_W-1:0] LookupPhase = PHASE_W'(3);

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;
  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  // Crossings of eight cycles, cut short only by a resync. L1A and ECR come
  // at a crossing start, and the record of the crossing is decoded in its
  // fourth cycle.
  logic [PHASE_W-1:0] phase_q;
  logic running_q;
  logic lookup_valid_q;
  logic lookup_new;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q        <= '0;
      running_q      <= 1'b0;
      lookup_valid_q <= 1'b0;
    end else begin
      if (crossing_start) begin
        phase_q   <= PHASE_W'(1);
        running_q <= 1'b1;
      end else if (running_q) begin
        phase_q <= phase_q + 1'b1;
      end
      if (lookup_new) begin
        lookup_valid_q <= 1'b1;
      end
    end
  end

  assign lookup_new = running_q && !crossing_start && phase_q == LookupPhase;

  always @(posedge clk) begin
    if (rst_n) begin
      assume (crossing_start == (resync || (running_q && phase_q == '0) || (!running_q && (l1a || ecr))));
      assume (!(l1a || ecr) || crossing_start);
    end
  end

  gt_timing_t timing;
  always_comb begin
    timing        = '0;
    timing.xing   = xing;
    timing.bunch  = bunch;
    timing.orbit  = orbit;
    timing.l1a    = l1a;
    timing.resync = resync;
    timing.ecr    = ecr;
  end

  logic                                   slots_flush;
  logic                                   slots_alloc;
  logic           [     EVENT_W-1:0]      slots_event_number;
  logic                                   flags_valid;
  logic           [      SLOT_W-1:0]      flags_slot;
  logic           [  NUM_TOWERS-1:0][1:0] flags;
  logic                                   runs_flush;
  logic                                   runs_close;
  logic                                   runs_append;
  logic           [     EVENT_W-1:0]      runs_event_number;
  logic                                   runs_consume;
  logic                                   runs_consume_own;
  logic           [     EVENT_W-1:0]      runs_consume_number;
  logic                                   runs_valid;
  logic                                   runs_flushed;
  logic                                   runs_renumbered;
  logic           [     EVENT_W-1:0]      runs_first;
  gt_frag_desc_t                          desc;
  logic                                   desc_valid;
  logic           [L1A_FIFO_PTR_W:0]      fifo_count;
  logic                                   lost;
  gt_l1b_events_t                         csr_events;
  logic           [     EVENT_W-1:0]      next_event;

  gt_l1b_events u_events (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .tcd_timing                (timing),
      .tcd_throttle              (throttle),
      .lbuf_events_lookup        (lookup),
      .lbuf_events_lookup_valid  (lookup_valid_q),
      .lbuf_events_lookup_new    (lookup_new),
      .events_slots_flush        (slots_flush),
      .events_slots_alloc        (slots_alloc),
      .events_slots_event_number (slots_event_number),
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
      .l1b_evb_desc              (desc),
      .l1b_evb_desc_valid        (desc_valid),
      .evb_l1b_desc_pop          (desc_pop),
      .l1b_tcd_fifo_count        (fifo_count),
      .l1b_tcd_lost              (lost),
      .l1b_csr_events            (csr_events),
      .l1b_csr_next_event        (next_event)
  );

  gt_l1b_runs u_runs (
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
      .runs_events_first         (runs_first)
  );

  // the output handler pops only a shown descriptor
  always @(posedge clk) begin
    if (rst_n) begin
      assume (!desc_pop || desc_valid);
    end
  end

  // Event numbers, loss and classes as the specification gives them. The
  // loss of an L1A shows on the lost port in the next cycle, so the count of
  // L1A FIFO entries and the write index take that L1A one cycle late.
  logic [EVENT_W-1:0] next_q;
  logic [EVENT_W-1:0] number;
  logic lost_state_q;
  logic lost_state;
  logic resync_q;
  logic l1a_q;
  logic ecr_apply;
  logic accepted;
  logic [FifoCountW-1:0] entries_q;
  logic [FifoCountW-1:0] entries;
  logic [L1A_FIFO_PTR_W-1:0] write_index_q;
  logic [L1A_FIFO_PTR_W-1:0] write_index;
  logic [OutW-1:0] pending_q;
  logic pop;
  logic fifo_pop;
  logic may_lose_q;

  assign accepted = l1a_q && !lost;
  assign lost_state = lost || (lost_state_q && !resync_q);
  assign ecr_apply = ecr && (resync || !lost_state);
  assign number = (resync || ecr_apply) ? '0 : next_q;
  assign entries = entries_q + FifoCountW'(accepted);
  assign write_index = write_index_q + L1A_FIFO_PTR_W'(accepted);
  assign pop = desc_pop && desc_valid;
  assign fifo_pop = pop && !resync
      && (desc.event_type == EVENT_NORMAL || desc.event_type == EVENT_EMPTY);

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
      may_lose_q    <= !resync && (lost_state || entries == FifoCountW'(L1A_FIFO_DEPTH));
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
  logic tracked_flushed_q;
  logic tracked_new_q;
  logic tracked_lost_q;
  logic tracked_lost;
  logic [L1A_FIFO_PTR_W-1:0] tracked_index_q;
  logic tracked_pop;
  gt_event_type_e tracked_type;

  assign tracked_lost = tracked_new_q ? lost : tracked_lost_q;
  assign tracked_pop  = tracking_q && pop && ahead_q == '0;

  always_comb begin
    if (tracked_flushed_q || resync) begin
      tracked_type = EVENT_FLUSHED;
    end else if (tracked_lost) begin
      tracked_type = EVENT_LOST;
    end else begin
      tracked_type = tracked_normal_q ? EVENT_NORMAL : EVENT_EMPTY;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking_q    <= 1'b0;
      tracked_new_q <= 1'b0;
    end else begin
      tracked_new_q <= 1'b0;
      if (!tracking_q && pick && l1a) begin
        tracking_q <= 1'b1;
        tracked_new_q <= 1'b1;
        ahead_q <= pending_q - OutW'(pop);
        tracked_number_q <= number;
        tracked_normal_q  <= (resync || throttle == THROTTLE_READY
                              || throttle == THROTTLE_WARNING) && slots_free;
        tracked_flushed_q <= 1'b0;
        tracked_index_q <= write_index;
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

  // The L1A FIFO RAM is cut from the proof and modeled here for the fields
  // that steer the output, the event number and type of every entry.
  logic ram_write;
  logic ram_read;
  logic [L1A_FIFO_PTR_W-1:0] ram_addr;
  gt_frag_desc_t ram_wdata;
  gt_frag_desc_t ram_rdata;
  logic [EVENT_W-1:0] stored_number_q[L1A_FIFO_DEPTH];
  gt_event_type_e stored_type_q[L1A_FIFO_DEPTH];
  logic [L1A_FIFO_PTR_W-1:0] read_addr_q;

  assign ram_write = u_events.commit;
  assign ram_read  = u_events.fetch && !u_events.commit;
  assign ram_addr  = ram_write ? u_events.commit_ptr_q : u_events.read_ptr_q;
  assign ram_wdata = u_events.commit_desc;
  assign ram_rdata = gt_frag_desc_t'(u_events.fifo_rdata);

  always_ff @(posedge clk) begin
    if (ram_write) begin
      stored_number_q[ram_addr] <= ram_wdata.event_number;
      stored_type_q[ram_addr]   <= ram_wdata.event_type;
    end
    if (ram_read) begin
      read_addr_q <= ram_addr;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assume (ram_rdata.event_number == stored_number_q[read_addr_q]);
      assume (ram_rdata.event_type == stored_type_q[read_addr_q]);
    end
  end

  if (CHECK == 0) begin : g_order
    always @(posedge clk) begin
      if (rst_n) begin
        // no descriptor without a pending L1A
        assert (!desc_valid || pending_q != '0);
        // the tracked L1A gives exactly its descriptor, in its place and with its number
        assert (!tracked_pop || desc.event_type == tracked_type);
        assert (!tracked_pop || runs_renumbered || desc.event_number == tracked_number_q);
        cover (tracked_pop && tracked_type == EVENT_FLUSHED && tracked_number_q == 24'd1);
        cover (tracked_pop && tracked_type == EVENT_NORMAL && tracked_number_q == 24'd1);
        cover (tracked_pop && tracked_type == EVENT_EMPTY && ecr_apply);
      end
    end
  end

  if (CHECK == 1) begin : g_classes
    always @(posedge clk) begin
      if (rst_n) begin
        // an L1A is lost exactly when the L1A FIFO is full or an earlier one was lost
        assert (!l1a_q || lost == may_lose_q);
        assert (l1a_q || !lost);
        // normal events, and only they, take a slot
        assert (slots_alloc == (l1a && !(!resync && (lost_state || entries == FifoCountW'(
                L1A_FIFO_DEPTH))) && (resync || throttle == THROTTLE_READY
                || throttle == THROTTLE_WARNING) && slots_free));
        assert (fifo_count == entries);
        // lemmas for k-induction
        assert (u_events.next_event_q == next_q);
        assert (u_events.lost_q == lost_state);
        assert (entries <= FifoCountW'(L1A_FIFO_DEPTH));
        assert (u_events.write_ptr_q == write_index);
        assert (u_events.pending_count_q <= 3'(PENDING_DEPTH));
        assert (32'(u_events.pending_count_q) <= 32'(u_events.fifo_count_q));
        assert (u_events.pending_count_q == 3'(L1A_FIFO_PTR_W'(u_events.write_ptr_q
                                                              - u_events.commit_ptr_q)));
        // the record of a crossing's L1A is committed by its fifth cycle
        assert (running_q || (u_events.pending_count_q == '0 && u_events.fifo_count_q == '0));
        assert (!(phase_q == '0 || phase_q >= PHASE_W'(5)) || u_events.pending_count_q == '0);
        assert (u_events.pending_count_q <= 3'd1);
        assert (!(phase_q == PHASE_W'(4) && u_events.pending_count_q != '0)
                || u_events.pending_seen_q[u_events.pending_head_q]);
        assert (u_events.pending_tail_q == PENDING_PTR_W'(u_events.pending_head_q
                                                          + PENDING_PTR_W'(u_events.pending_count_q)));
        assert (u_events.write_ptr_q == L1A_FIFO_PTR_W'(u_events.read_ptr_q
                                                        + L1A_FIFO_PTR_W'(u_events.fifo_count_q)));
        assert (u_events.commit_ptr_q == L1A_FIFO_PTR_W'(u_events.read_ptr_q
                + L1A_FIFO_PTR_W'(u_events.fifo_count_q - FifoCountW'(u_events.pending_count_q))));
        assert (!u_events.head_loaded_q || (read_addr_q == u_events.read_ptr_q
                                            && u_events.fifo_count_q > FifoCountW'(u_events.pending_count_q)));
        for (int index = 0; index < L1A_FIFO_DEPTH; index++) begin
          assert (!(FifoCountW'(L1A_FIFO_PTR_W'(L1A_FIFO_PTR_W'(index) - u_events.read_ptr_q))
                    < u_events.fifo_count_q - FifoCountW'(u_events.pending_count_q))
                  || stored_type_q[index] == EVENT_NORMAL || stored_type_q[index] == EVENT_EMPTY);
        end
        for (int entry = 0; entry < PENDING_DEPTH; entry++) begin
          assert (!(3'(PENDING_PTR_W'(PENDING_PTR_W'(entry) - u_events.pending_head_q))
                    < u_events.pending_count_q)
                  || u_events.pending_q[entry].event_type == EVENT_NORMAL
                  || u_events.pending_q[entry].event_type == EVENT_EMPTY);
        end
        cover (l1a_q && lost && !lost_state_q);
      end
    end
  end

endmodule
