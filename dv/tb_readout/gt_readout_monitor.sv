module gt_readout_monitor
  import gt_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 flush,
    input logic [         31:0] cycle,
    input logic [NUM_LANES-1:0] tt_valid,
    input logic                 m_axis_tvalid,
    input logic                 pready,
    input logic [          2:0] throttle
);

  int events_file;
  logic [2:0] throttle_seen = '0;
  int unsigned since_release = 0;

  initial events_file = $fopen("readout_events.txt", "w");

  always @(posedge clk) begin
    if (throttle !== throttle_seen) begin
      $fdisplay(events_file, "%0d throttle %0d", cycle, throttle);
      throttle_seen <= throttle;
    end

    // ports around reset
    since_release <= rst_n ? since_release + 1 : 0;
    if (!rst_n || since_release < 4) begin
      $fdisplay(events_file, "%0d reset rst_n %b tt_valid %b tvalid %b pready %b", cycle, rst_n,
                tt_valid, m_axis_tvalid, pready);
    end
  end

  always @(flush) $fflush(events_file);

  final $fclose(events_file);

endmodule
