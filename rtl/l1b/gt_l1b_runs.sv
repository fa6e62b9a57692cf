module gt_l1b_runs
  import gt_pkg::*;
  import gt_l1b_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    // applied in this order within a cycle
    input  logic               events_runs_flush,
    input  logic               events_runs_close,
    input  logic               events_runs_consume,
    input  logic               events_runs_consume_own,
    input  logic [EVENT_W-1:0] events_runs_consume_number,
    input  logic               events_runs_append,
    input  logic [EVENT_W-1:0] events_runs_event_number,
    // head of the output order
    output logic               runs_events_valid,
    output logic               runs_events_flushed,
    output logic               runs_events_renumbered,
    output logic [EVENT_W-1:0] runs_events_first,
    // merge of a full queue, and the queue at its limit
    output logic               runs_events_merge,
    output logic               runs_tcd_full
);

  localparam int unsigned RunCountW = RUN_PTR_W + 1;

  typedef struct packed {
    logic                   flushed;
    logic                   renumbered;
    logic [EVENT_W-1:0]     first;
    logic [RUN_COUNT_W-1:0] count;
  } run_t;

  run_t [RUN_DEPTH-1:0] runs_q;
  logic [RunCountW-1:0] run_count_q;
  logic open_q;

  run_t [RUN_DEPTH-1:0] runs_next;
  logic [RunCountW-1:0] run_count_next;
  logic open_next;

  run_t [RUN_DEPTH-1:0] runs_taken;
  logic [RunCountW-1:0] run_count_taken;
  logic open_taken;
  logic queue_full;
  logic merge;
  logic join_tail;
  run_t [RUN_DEPTH-1:0] runs_joined;
  run_t [RUN_DEPTH-1:0] runs_started;
  logic [RunCountW-1:0] run_count_started;

  // resync and fragments taken at the head
  always_comb begin
    runs_taken      = runs_q;
    run_count_taken = run_count_q;
    open_taken      = open_q && !events_runs_flush && !events_runs_close;

    if (events_runs_flush) begin
      for (int run = 0; run < RUN_DEPTH; run++) begin
        runs_taken[run].flushed = 1'b1;
      end
    end

    // An L1A FIFO entry carries its own number, which also rebases a
    // renumbered run.
    if (events_runs_consume && (run_count_q != '0)) begin
      if (runs_q[0].count == RUN_COUNT_W'(1)) begin
        for (int run = 0; run < RUN_DEPTH - 1; run++) begin
          runs_taken[run] = runs_taken[run+1];
        end
        runs_taken[RUN_DEPTH-1] = '0;
        run_count_taken = run_count_q - 1'b1;
        if (run_count_taken == '0) begin
          open_taken = 1'b0;
        end
      end else begin
        runs_taken[0].count = runs_q[0].count - 1'b1;
        runs_taken[0].first = (events_runs_consume_own ? events_runs_consume_number
                                                       : runs_q[0].first) + 1'b1;
      end
    end
  end

  // A new L1A joins the open run or starts one. With the queue full, the two
  // oldest runs merge if both are flushed, or else the L1A joins the newest
  // run. Either way the merged run no longer carries exact numbers.
  assign queue_full = !open_taken && (run_count_taken == RunCountW'(RUN_DEPTH));
  assign merge = queue_full && runs_taken[1].flushed;
  assign join_tail = open_taken || (queue_full && !runs_taken[1].flushed);

  always_comb begin
    runs_joined = runs_taken;
    for (int run = 0; run < RUN_DEPTH; run++) begin
      if (RunCountW'(run + 1) == run_count_taken) begin
        runs_joined[run].count = runs_taken[run].count + 1'b1;
        runs_joined[run].renumbered = runs_taken[run].renumbered || queue_full;
      end
    end
  end

  always_comb begin
    runs_started = runs_taken;
    run_count_started = run_count_taken;
    if (merge) begin
      runs_started[0].count = runs_taken[0].count + runs_taken[1].count;
      runs_started[0].renumbered = 1'b1;
      for (int run = 1; run < RUN_DEPTH - 1; run++) begin
        runs_started[run] = runs_taken[run+1];
      end
      runs_started[RUN_DEPTH-1] = '0;
      run_count_started = run_count_taken - 1'b1;
    end
    for (int run = 0; run < RUN_DEPTH; run++) begin
      if (RunCountW'(run) == run_count_started) begin
        runs_started[run] = '{
            flushed: 1'b0,
            renumbered: 1'b0,
            first: events_runs_event_number,
            count: RUN_COUNT_W'(1)
        };
      end
    end
    run_count_started = run_count_started + 1'b1;
  end

  always_comb begin
    runs_next      = runs_taken;
    run_count_next = run_count_taken;
    open_next      = open_taken;
    if (events_runs_append && join_tail) begin
      runs_next = runs_joined;
      open_next = 1'b1;
    end else if (events_runs_append) begin
      runs_next      = runs_started;
      run_count_next = run_count_started;
      open_next      = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      runs_q      <= '0;
      run_count_q <= '0;
      open_q      <= 1'b0;
    end else if (events_runs_flush || events_runs_close || events_runs_consume
                 || events_runs_append) begin
      runs_q      <= runs_next;
      run_count_q <= run_count_next;
      open_q      <= open_next;
    end
  end

  assign runs_events_valid = run_count_q != '0;
  assign runs_events_flushed = runs_q[0].flushed;
  assign runs_events_renumbered = runs_q[0].renumbered;
  assign runs_events_first = runs_q[0].first;

  assign runs_events_merge = events_runs_append && queue_full;
  assign runs_tcd_full = run_count_q == RunCountW'(RUN_DEPTH);

endmodule
