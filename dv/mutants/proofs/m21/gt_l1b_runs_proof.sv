module gt_l1b_runs_proof
  import gt_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               events_runs_flush,
    input  logic               events_runs_close,
    input  logic               events_runs_consume,
    input  logic               events_runs_consume_own,
    input  logic [EVENT_W-1:0] events_runs_consume_number,
    input  logic               events_runs_append,
    input  logic [EVENT_W-1:0] events_runs_event_number,
    output logic               runs_events_valid,
    output logic               runs_events_flushed,
    output logic [EVENT_W-1:0] runs_events_first
);

  // the renumbered flag is read only by the event checker
  gt_l1b_runs u_runs (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .events_runs_flush         (events_runs_flush),
      .events_runs_close         (events_runs_close),
      .events_runs_consume       (events_runs_consume),
      .events_runs_consume_own   (events_runs_consume_own),
      .events_runs_consume_number(events_runs_consume_number),
      .events_runs_append        (events_runs_append),
      .events_runs_event_number  (events_runs_event_number),
      .runs_events_valid         (runs_events_valid),
      .runs_events_flushed       (runs_events_flushed),
      .runs_events_renumbered    (),
      .runs_events_first         (runs_events_first)
  );

endmodule
