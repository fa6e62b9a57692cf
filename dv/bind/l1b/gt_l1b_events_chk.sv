module gt_l1b_events_chk
  import gt_pkg::*;
  import gt_l1b_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = L1A_FIFO_DEPTH,
    localparam int unsigned FifoEntryAddrW = $clog2(FIFO_DEPTH)
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               flush,
    input logic                               ecr,
    input gt_throttle_e                       throttle,
    input logic                               slots_free,
    input logic                               slots_alloc,
    input logic                               l1a,
    input logic                               l1a_accept,
    input logic                               l1a_lost,
    input logic            [FifoEntryAddrW:0] fifo_count,
    input logic                               fifo_pop,
    input logic                               fetch,
    input logic                               commit,
    input logic            [ PENDING_PTR_W:0] pending_count,
    input logic                               runs_valid,
    input logic            [     EVENT_W-1:0] runs_first,
    input logic                               runs_renumbered,
    input gt_cal_mark_t                       cal_mark,
    input gt_cal_outcome_t                    cal_outcome,
    input logic                               show_fifo,
    input logic            [             1:0] ahead_count,
    input logic            [             1:0] ahead_loaded,
    input logic                               ahead_take,
    input logic                               ahead_capture,
    input logic            [     EVENT_W-1:0] ram_number,
    input gt_event_type_e                     ram_type,
    input logic                               head_held,
    input gt_frag_desc_t                      desc,
    input logic                               desc_valid,
    input logic                               desc_pop
);

  // the first edge can come at time zero, before the inputs are driven
  bit started_q;
  always_ff @(posedge clk) started_q <= 1'b1;

  logic popped_q;
  logic [EVENT_W-1:0] last_number_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped_q <= 1'b0;
    end else if (desc_pop && desc_valid) begin
      popped_q      <= 1'b1;
      last_number_q <= desc.event_number;
    end
  end

  control_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> !$isunknown(
      {l1a, flush, desc_pop, desc_valid}
  ))
  else $error("L1A FIFO control unknown");

  fifo_push_not_full_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1a_accept |-> flush || fifo_count < (FifoEntryAddrW + 1)'(FIFO_DEPTH))
  else $error("push into a full L1A FIFO");

  fifo_pop_not_empty_a :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> fifo_count != '0)
  else $error("pop from an empty L1A FIFO");

  fifo_count_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q |-> fifo_count <= (FifoEntryAddrW + 1)'(FIFO_DEPTH))
  else $error("L1A FIFO count past its depth");

  one_fifo_ram_access_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit && fetch))
  else $error("L1A FIFO record written and read in one cycle");

  commit_pending_a :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> pending_count != '0)
  else $error("record committed with no L1A waiting");

  pending_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1a_accept |-> flush || pending_count < (PENDING_PTR_W + 1)'(PENDING_DEPTH))
  else $error("pending L1A queue overrun");

  lost_or_accepted_a :
  assert property (@(posedge clk) disable iff (!rst_n) l1a |-> l1a_accept != l1a_lost)
  else $error("L1A both lost and accepted");

  every_fifo_entry_in_a_run_a :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count != '0 |-> runs_valid)
  else $error("L1A FIFO entry outside the run queue");

  // handshake of the descriptor stream
  pop_only_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) desc_pop |-> desc_valid)
  else $error("descriptor popped while not valid");

  // The register holds the head of its own cycle. A merge may mark the run
  // of a shown descriptor, so the mark alone may rise before the pop, and a
  // resync turns it into a flushed one in the next cycle. An own entry is
  // ready at the head once the register or the read-ahead stage holds it.
  logic head_valid;

  assign head_valid = runs_valid && (!show_fifo || head_held || ahead_loaded != '0);

  gt_frag_desc_t desc_unmarked;

  always_comb begin
    desc_unmarked = desc;
    desc_unmarked.renumbered = 1'b0;
  end

  desc_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid && !desc_pop && !flush |=> desc_valid && $stable(
      desc_unmarked
  ))
  else $error("descriptor changed before its pop");

  desc_flushed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid && !desc_pop && flush |=> desc_valid && desc.event_type == EVENT_FLUSHED)
  else $error("descriptor not flushed after a resync");

  desc_head_shown_a :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid |-> head_valid)
  else $error("registered descriptor no longer at the head");

  // An own head is at hand for the next cycle when it stays shown or the
  // read-ahead stage holds it, the entry after a popped one included. Lost
  // and flushed heads are always ready.
  logic at_hand_q;
  logic [FifoEntryAddrW:0] committed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_hand_q <= 1'b0;
    end else begin
      at_hand_q <= !flush && ((head_held && !fifo_pop) || ahead_loaded != '0);
    end
  end

  assign committed = fifo_count - (FifoEntryAddrW + 1)'(pending_count);

  desc_no_bubble_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && !flush && runs_valid && (!show_fifo || at_hand_q) |-> desc_valid)
  else $error("ready head not shown");

  // A commit write costs the read-ahead at most the one read it displaces,
  // so every cycle without one leaves the next committed entry read or at
  // hand.
  ahead_filled_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && !flush && !commit |=> ahead_count != '0
      || committed <= (FifoEntryAddrW + 1)'(head_held))
  else $error("committed L1A FIFO entry not read ahead after a free cycle");

  // the held flag follows the register, shown and own
  head_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && !flush |-> head_held == (desc_valid && show_fifo))
  else $error("held L1A FIFO head and shown descriptor disagree");

  ahead_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch |-> ahead_count - 2'(ahead_take) < 2'd2)
  else $error("L1A FIFO read with the read-ahead stage full");

  ahead_loaded_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> ahead_count <= 2'd2)
  else $error("read-ahead stage holds more than two entries");

  // The RAM promises read data only in the cycle after a read, so the stage
  // takes it in that cycle and in no other.
  ahead_capture_after_read_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && ahead_capture |-> $past(
      fetch && !commit
  ))
  else $error("read-ahead stage took L1A FIFO RAM data outside the cycle after a read");

  ahead_capture_every_read_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && fetch && !commit && !flush |=> ahead_capture || flush)
  else $error("L1A FIFO read data not taken in the cycle after the read");

  ahead_capture_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) ahead_capture |-> !$isunknown(
      {ram_number, ram_type}
  ))
  else $error("read-ahead stage took unknown L1A FIFO RAM data");

  ahead_committed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q |-> (FifoEntryAddrW + 1)'(ahead_count) + (FifoEntryAddrW + 1)'(head_held)
      <= committed)
  else $error("read-ahead stage past the committed L1A FIFO entries");

  // a bad candidate part reaches the fragment as count 0, zero positions and zero sums
  desc_cand_bad_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid && desc.record.cand_bad |-> desc.record.cand_count == '0
      && desc.record.cand == '0 && desc.record.met == '0)
  else $error("bad candidate part with candidates in its descriptor");

  desc_mark_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid && desc.renumbered && !desc_pop |=> desc.renumbered)
  else $error("renumbered mark of a shown descriptor cleared");

  // numbers restart at 0 after resync or ECR and are consecutive otherwise
  desc_consecutive_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_pop && desc_valid && popped_q |->
      desc.event_number == last_number_q + 1'b1 || desc.event_number == '0)
  else $error("descriptor event number %0d after %0d", desc.event_number, last_number_q);

  desc_renumbered_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid |-> desc.renumbered == runs_renumbered)
  else $error("descriptor and run queue disagree on the renumbered mark");

  fifo_number_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && desc_valid && !desc.renumbered
      && (desc.event_type == EVENT_NORMAL || desc.event_type == EVENT_EMPTY)
      |-> desc.event_number == runs_first)
  else $error("L1A FIFO head and run queue disagree on the event number");

  // Every L1A gives exactly one descriptor, in order, with its own number
  // since the last resync or ECR. The expected descriptors wait in L1A order
  // in a ring, and a resync turns every pending one into a flushed one. A pop
  // in the resync cycle takes the descriptor shown before the resync.
  localparam int unsigned RingW = 12;
  localparam int unsigned FifoCountW = FifoEntryAddrW + 1;

  logic [EVENT_W-1:0] expected_number_q[2**RingW];
  gt_event_type_e expected_type_q[2**RingW];
  gt_cal_mark_t expected_cal_q[2**RingW];
  logic [RingW-1:0] expected_head_q;
  logic [RingW-1:0] expected_tail_q;
  logic [RingW-1:0] flushed_ahead_q;
  logic [EVENT_W-1:0] next_number_q;
  logic lost_state_q;
  logic [FifoCountW-1:0] entries_q;

  logic [RingW-1:0] flushed_ahead;
  logic [EVENT_W-1:0] next_number;
  logic lost_state;
  logic [FifoCountW-1:0] entries;
  logic lost_expected;
  logic normal_expected;
  gt_event_type_e expected_type;
  gt_event_type_e head_type;
  logic pop;
  logic pending;

  assign pop = desc_pop && desc_valid;
  assign pending = expected_head_q != expected_tail_q;
  assign flushed_ahead = flush ? expected_tail_q - expected_head_q : flushed_ahead_q;
  assign lost_state = lost_state_q && !flush;
  assign entries = flush ? '0 : entries_q;
  assign next_number = (flush || (ecr && !lost_state)) ? '0 : next_number_q;
  assign lost_expected = !flush && (lost_state || entries == FifoCountW'(FIFO_DEPTH));
  assign normal_expected = !lost_expected && slots_free
      && (flush || throttle == THROTTLE_READY || throttle == THROTTLE_WARNING);
  assign expected_type = lost_expected ? EVENT_LOST : normal_expected ? EVENT_NORMAL : EVENT_EMPTY;
  assign head_type = (flushed_ahead_q != '0) ? EVENT_FLUSHED : expected_type_q[expected_head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_head_q <= '0;
      expected_tail_q <= '0;
      flushed_ahead_q <= '0;
      next_number_q   <= '0;
      lost_state_q    <= 1'b0;
      entries_q       <= '0;
    end else begin
      expected_head_q <= expected_head_q + RingW'(pop && pending);
      expected_tail_q <= expected_tail_q + RingW'(l1a);
      flushed_ahead_q <= flushed_ahead - RingW'(pop && flushed_ahead != '0);
      next_number_q <= l1a ? next_number + 1'b1 : next_number;
      lost_state_q <= lost_state || (l1a && lost_expected);
      entries_q       <= entries + FifoCountW'(l1a && !lost_expected)
          - FifoCountW'(pop && !flush && (head_type == EVENT_NORMAL || head_type == EVENT_EMPTY));
    end
  end

  always_ff @(posedge clk) begin
    if (l1a) begin
      expected_number_q[expected_tail_q] <= next_number;
      expected_type_q[expected_tail_q]   <= expected_type;
      expected_cal_q[expected_tail_q]    <= cal_mark.calibration ? cal_mark : '0;
    end
  end

  l1a_class_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1a |-> l1a_lost == lost_expected && slots_alloc == normal_expected)
  else $error("L1A lost, normal or empty against the rules");

  descriptor_pending_a :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> pending)
  else $error("descriptor without a pending L1A");

  descriptor_type_a :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> desc.event_type == head_type)
  else $error("descriptor of type %0d, expected %0d", desc.event_type, head_type);

  descriptor_number_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && !desc.renumbered |-> desc.event_number == expected_number_q[expected_head_q])
  else
    $error(
        "descriptor of event %0d, expected %0d",
        desc.event_number,
        expected_number_q[expected_head_q]
    );

  // The calibration mark of a marked L1A reaches its descriptor when it keeps
  // an L1A FIFO entry. Lost and flushed descriptors carry none.
  descriptor_cal_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop |-> desc.cal == ((head_type == EVENT_NORMAL || head_type == EVENT_EMPTY) ?
      expected_cal_q[expected_head_q] : '0))
  else $error("descriptor calibration mark %06x", desc.cal);

  // one outcome for each marked L1A, refused unless the event is normal
  cal_outcome_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1a && cal_mark.calibration |=> cal_outcome.valid
      && cal_outcome.refused == !$past(
      slots_alloc
  ))
  else $error("marked L1A without its outcome");

  cal_outcome_marked_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && cal_outcome.valid |-> $past(
      l1a && cal_mark.calibration
  ))
  else $error("calibration outcome without a marked L1A");

  cal_outcome_pulse_a :
  assert property (@(posedge clk) disable iff (!rst_n) cal_outcome.refused |-> cal_outcome.valid)
  else $error("refused without a valid outcome");

  expected_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) expected_tail_q - expected_head_q != '1)
  else $error("checker ring of expected descriptors overflows");

endmodule

bind gt_l1b_events gt_l1b_events_chk #(
    .FIFO_DEPTH(FIFO_DEPTH)
) u_gt_l1b_events_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush          (flush),
    .ecr            (tcd_timing.ecr),
    .throttle       (tcd_throttle),
    .slots_free     (slots_events_free),
    .slots_alloc    (events_slots_alloc),
    .l1a            (l1a),
    .l1a_accept     (l1a_accept),
    .l1a_lost       (l1a_lost),
    .fifo_count     (fifo_count_q),
    .fifo_pop       (fifo_pop),
    .fetch          (fetch),
    .commit         (commit),
    .pending_count  (pending_count_q),
    .runs_valid     (runs_events_valid),
    .runs_first     (runs_events_first),
    .runs_renumbered(runs_events_renumbered),
    .cal_mark       (cal_l1b_mark),
    .cal_outcome    (l1b_cal_outcome),
    .show_fifo      (show_fifo),
    .ahead_count    (ahead_count),
    .ahead_loaded   (ahead_loaded_q),
    .ahead_take     (ahead_take),
    .ahead_capture  (ahead_capture),
    .ram_number     (fifo_desc.event_number),
    .ram_type       (fifo_desc.event_type),
    .head_held      (head_held_q),
    .desc           (l1b_evb_desc),
    .desc_valid     (l1b_evb_desc_valid),
    .desc_pop       (evb_l1b_desc_pop)
);
