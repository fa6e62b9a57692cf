module gt_l1b_runs_chk
  import gt_pkg::*;
  import gt_l1b_pkg::*;
#(
    parameter  int unsigned RUN_QUEUE_DEPTH = RUN_DEPTH,
    localparam int unsigned RunPtrW         = $clog2(RUN_QUEUE_DEPTH),
    localparam int unsigned RunW            = 2 + EVENT_W + RUN_COUNT_W
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [RUN_QUEUE_DEPTH-1:0][RunW-1:0] runs,
    input logic [          RunPtrW:0]           run_count,
    input logic                                 open,
    input logic                                 flush,
    input logic                                 close,
    input logic                                 consume,
    input logic                                 append,
    input logic                                 merge,
    input logic                                 full
);

  // the first edge can come at time zero, before the inputs are driven
  bit started_q;
  always_ff @(posedge clk) started_q <= 1'b1;

  logic [RUN_QUEUE_DEPTH-1:0] flushed;
  logic [RUN_QUEUE_DEPTH-1:0] renumbered;
  logic [RUN_QUEUE_DEPTH-1:0] saturated;
  logic [RUN_QUEUE_DEPTH-1:0] empty;
  logic [        RunPtrW-1:0] tail;
  logic                       unused_runs;

  for (genvar index = 0; index < RUN_QUEUE_DEPTH; index++) begin : g_fields
    assign flushed[index]    = runs[index][RunW-1];
    assign renumbered[index] = runs[index][RunW-2];
    assign saturated[index]  = runs[index][RUN_COUNT_W-1:0] == '1;
    assign empty[index]      = runs[index][RUN_COUNT_W-1:0] == '0;
  end

  assign tail = RunPtrW'(run_count - 1'b1);

  // an L1A that needs a new run while the queue holds its depth, after the
  // resync and the fragment taken in the same cycle
  logic head_leaves;
  logic open_after;
  logic [RunPtrW:0] count_after;
  logic overrun;

  assign head_leaves = consume && (run_count != '0) && (runs[0][RUN_COUNT_W-1:0] == RUN_COUNT_W'(1));
  assign count_after = run_count - (RunPtrW + 1)'(head_leaves);
  assign open_after = open && !flush && !close && (count_after != '0);
  assign overrun = append && !open_after && (count_after == (RunPtrW + 1)'(RUN_QUEUE_DEPTH));

  // numbering fields are not checked here
  assign unused_runs = ^runs;

  run_count_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q |-> run_count <= (RunPtrW + 1)'(RUN_QUEUE_DEPTH))
  else $error("run queue count past its depth");

  open_needs_run_a :
  assert property (@(posedge clk) disable iff (!rst_n) open |-> run_count != '0)
  else $error("open run with an empty run queue");

  consume_needs_run_a :
  assert property (@(posedge clk) disable iff (!rst_n) consume |-> run_count != '0)
  else $error("fragment taken with no pending event");

  for (genvar index = 0; index < RUN_QUEUE_DEPTH; index++) begin : g_run
    runs_hold_events_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        (RunPtrW + 1)'(index) < run_count |-> !empty[index])
    else $error("run %0d holds no event", index);

    if (index > 0) begin : g_order
      flushed_runs_lead_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          (RunPtrW + 1)'(index) < run_count && flushed[index] |-> flushed[index-1])
      else $error("flushed run %0d behind a pending one", index);
    end
  end

  open_run_not_flushed_a :
  assert property (@(posedge clk) disable iff (!rst_n) open |-> !flushed[tail])
  else $error("open run is flushed");

  // a full queue is never overrun without the mark
  overrun_reported_a :
  assert property (@(posedge clk) disable iff (!rst_n) merge == overrun)
  else $error("run queue merge pulse %0b for an overrun %0b", $sampled(merge), $sampled(overrun));

  overrun_merges_flushed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      overrun && (flushed[1] || flush) |=> renumbered[0]
      && run_count == (RunPtrW + 1)'(RUN_QUEUE_DEPTH))
  else $error("merged flushed runs not marked renumbered");

  overrun_joins_newest_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      overrun && !(flushed[1] || flush) |=> renumbered[RUN_QUEUE_DEPTH-1]
      && run_count == (RunPtrW + 1)'(RUN_QUEUE_DEPTH))
  else $error("newest run joined without the renumbered mark");

  full_at_depth_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      full == (run_count == (RunPtrW + 1)'(RUN_QUEUE_DEPTH)))
  else $error("run queue full flag differs from its count");

  no_count_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) append && open |-> !saturated[tail])
  else $error("run count overflow");

endmodule

bind gt_l1b_runs gt_l1b_runs_chk #(
    .RUN_QUEUE_DEPTH(RUN_QUEUE_DEPTH)
) u_gt_l1b_runs_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .runs     (runs_q),
    .run_count(run_count_q),
    .open     (open_q),
    .flush    (events_runs_flush),
    .close    (events_runs_close),
    .consume  (events_runs_consume),
    .append   (events_runs_append),
    .merge    (runs_events_merge),
    .full     (runs_tcd_full)
);
