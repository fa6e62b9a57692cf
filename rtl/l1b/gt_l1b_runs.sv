module gt_l1b_runs
  import gt_pkg::*;
  import gt_l1b_pkg::*;
#(
    parameter  int unsigned RUN_QUEUE_DEPTH = RUN_DEPTH,
    localparam int unsigned RunPtrW         = $clog2(RUN_QUEUE_DEPTH)
) (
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
    // head of the next cycle, after the commands of this one
    output logic               runs_events_next_valid,
    output logic               runs_events_next_flushed,
    output logic               runs_events_next_merged,
    output logic [EVENT_W-1:0] runs_events_next_first,
    // merge of a full queue, and the queue at its limit
    output logic               runs_events_merge,
    output logic               runs_tcd_full
);

  localparam int unsigned RunCountW = RunPtrW + 1;

  typedef struct packed {
    logic                   flushed;
    logic                   renumbered;
    logic [EVENT_W-1:0]     first;
    logic [RUN_COUNT_W-1:0] count;
  } run_t;

  run_t [RUN_QUEUE_DEPTH-1:0] runs_q;
  logic [RunCountW-1:0] run_count_q;
  logic open_q;

  run_t [RUN_QUEUE_DEPTH-1:0] runs_next;
  logic [RunCountW-1:0] run_count_next;
  logic open_next;

  // terms of the state alone, ready early in the cycle
  run_t [RUN_QUEUE_DEPTH:0] runs_ext;
  logic [RUN_QUEUE_DEPTH:0] tail_at;
  logic [RUN_QUEUE_DEPTH:0] free_at;
  logic [RUN_QUEUE_DEPTH:0][RUN_COUNT_W-1:0] count_grown;
  logic [RUN_COUNT_W-1:0] head_count_taken;
  logic [RUN_COUNT_W-1:0] pair_count;
  logic [RUN_COUNT_W-1:0] pair_count_taken;
  logic [EVENT_W-1:0] head_first_own;
  logic [EVENT_W-1:0] head_first_next;
  logic [EVENT_W-1:0] head_first_taken;
  logic head_single;
  logic queue_at_depth;
  run_t fresh_run;

  // decisions on the commands of this cycle
  logic head_leaves;
  logic head_taken;
  logic open_taken;
  logic queue_full;
  logic second_flushed;
  logic merge;
  logic join_tail;
  logic start;
  logic [RUN_QUEUE_DEPTH-1:0] fresh_at;

  // one empty entry past the last, for the shift
  assign runs_ext = {run_t'('0), runs_q};

  for (genvar index = 0; index <= RUN_QUEUE_DEPTH; index++) begin : g_position
    assign tail_at[index] = RunCountW'(index + 1) == run_count_q;
    assign free_at[index] = RunCountW'(index) == run_count_q;
    assign count_grown[index] = runs_ext[index].count + 1'b1;
  end

  // An L1A FIFO entry carries its own number, which also rebases a
  // renumbered run.
  assign head_single = runs_q[0].count == RUN_COUNT_W'(1);
  assign head_count_taken = runs_q[0].count - 1'b1;
  assign pair_count = runs_q[0].count + runs_q[1].count;
  assign pair_count_taken = pair_count - 1'b1;
  assign head_first_own = events_runs_consume_number + 1'b1;
  assign head_first_next = runs_q[0].first + 1'b1;

  // whether the entry is the own one follows a resync of this cycle, so both
  // sums are formed first
  assign head_first_taken = events_runs_consume_own ? head_first_own : head_first_next;
  assign queue_at_depth = run_count_q == RunCountW'(RUN_QUEUE_DEPTH);

  always_comb begin
    fresh_run = '{
        flushed: 1'b0,
        renumbered: 1'b0,
        first: events_runs_event_number,
        count: RUN_COUNT_W'(1)
    };
  end

  // resync, ECR and the fragment taken at the head come first
  assign head_taken = events_runs_consume && (run_count_q != '0);
  assign head_leaves = head_taken && head_single;
  assign open_taken = open_q && !events_runs_flush && !events_runs_close
      && !(head_leaves && (run_count_q == RunCountW'(1)));

  // A new L1A joins the open run or starts one. With the queue full, the two
  // oldest runs merge if both are flushed, or else the L1A joins the newest
  // run. Either way the merged run no longer carries exact numbers. A merge
  // needs the queue still full after the head is taken, so it never shifts.
  assign queue_full = !open_taken && queue_at_depth && !head_leaves;
  assign second_flushed = runs_q[1].flushed || events_runs_flush;
  assign merge = events_runs_append && queue_full && second_flushed;
  assign join_tail = events_runs_append && (open_taken || (queue_full && !second_flushed));
  assign start = events_runs_append && !join_tail && !merge;

  // Every entry is picked from early terms by the late decisions, so the
  // commands of the cycle only steer multiplexers.
  always_comb begin
    for (int run = 0; run < RUN_QUEUE_DEPTH; run++) begin
      if (merge) begin
        fresh_at[run] = run == RUN_QUEUE_DEPTH - 1;
      end else if (head_leaves) begin
        fresh_at[run] = start && free_at[run+1];
      end else begin
        fresh_at[run] = start && free_at[run];
      end
    end
  end

  always_comb begin
    for (int run = 0; run < RUN_QUEUE_DEPTH; run++) begin
      if (merge || head_leaves) begin
        runs_next[run] = runs_ext[run+1];
        if (join_tail && tail_at[run+1]) begin
          runs_next[run].count = count_grown[run+1];
        end
      end else begin
        runs_next[run] = runs_q[run];
        if (join_tail && tail_at[run]) begin
          runs_next[run].count = count_grown[run];
          runs_next[run].renumbered = runs_q[run].renumbered || queue_full;
        end
      end
      if (events_runs_flush) begin
        runs_next[run].flushed = 1'b1;
      end
      if (fresh_at[run]) begin
        runs_next[run] = fresh_run;
      end
    end

    // head of the queue, taken from without leaving
    if (merge) begin
      runs_next[0].flushed = 1'b1;
      runs_next[0].renumbered = 1'b1;
      runs_next[0].first = head_taken ? head_first_taken : runs_q[0].first;
      runs_next[0].count = head_taken ? pair_count_taken : pair_count;
    end else if (head_taken && !head_single) begin
      runs_next[0].first = head_first_taken;
      runs_next[0].count = (join_tail && tail_at[0]) ? runs_q[0].count : head_count_taken;
    end
  end

  always_comb begin
    run_count_next = run_count_q;
    if (head_leaves && !start) begin
      run_count_next = run_count_q - 1'b1;
    end else if (start && !head_leaves) begin
      run_count_next = run_count_q + 1'b1;
    end
  end

  assign open_next = events_runs_append || open_taken;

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

  assign runs_events_next_valid = run_count_next != '0;
  assign runs_events_next_flushed = runs_next[0].flushed;
  assign runs_events_next_merged = runs_next[0].renumbered;
  assign runs_events_next_first = runs_next[0].first;

  assign runs_events_merge = events_runs_append && queue_full;
  assign runs_tcd_full = queue_at_depth;

endmodule
