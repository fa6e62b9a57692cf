module gt_trigger_monitor
  import gt_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         flush,
    input logic [              31:0]                    cycle,
    input logic [  NUM_TT_LANES-1:0][  LINK_WORD_W-1:0] tt_data,
    input logic [     NUM_LANES-1:0]                    tt_valid,
    input logic [NUM_HALO_PORTS-1:0]                    halo_valid,
    input logic [NUM_HALO_PORTS-1:0][      BUNCH_W-1:0] halo_stamp,
    input logic [NUM_HALO_PORTS-1:0][HALO_EDGE_MAX-1:0] halo_edge,
    input logic                                         m_axis_tvalid,
    input logic                                         pready,
    input logic [               2:0]                    throttle
);

  int lanes_file;
  int halo_file;
  int events_file;
  logic [2:0] throttle_seen = '0;
  int unsigned since_release = 0;

  initial begin
    lanes_file  = $fopen("tt_lanes.txt", "w");
    halo_file   = $fopen("halo_out.txt", "w");
    events_file = $fopen("tb_events.txt", "w");
  end

  always @(posedge clk) begin
    if (^tt_valid === 1'bx) begin
      $fdisplay(events_file, "%0d unknown tt_valid %b", cycle, tt_valid);
    end else if (|tt_valid) begin
      $fdisplay(lanes_file, "%0d %b %h %h %h", cycle, tt_valid, tt_data[0], tt_data[1],
                tt_data[2]);
    end

    if (^halo_valid === 1'bx) begin
      $fdisplay(events_file, "%0d unknown halo_valid %b", cycle, halo_valid);
    end else if (|halo_valid) begin
      $fwrite(halo_file, "%0d %b", cycle, halo_valid);
      for (int port = 0; port < NUM_HALO_PORTS; port++) begin
        $fwrite(halo_file, " %h:%h", halo_stamp[port], halo_edge[port]);
      end
      $fwrite(halo_file, "\n");
    end

    // ports around reset, for the reset tests
    since_release <= rst_n ? since_release + 1 : 0;
    if (!rst_n || since_release < 4) begin
      $fdisplay(events_file, "%0d reset rst_n %b tt_valid %b tvalid %b pready %b", cycle, rst_n,
                tt_valid, m_axis_tvalid, pready);
    end

    if (throttle !== throttle_seen) begin
      $fdisplay(events_file, "%0d throttle %0d", cycle, throttle);
      throttle_seen <= throttle;
    end
  end

  final begin
    $fclose(lanes_file);
    $fclose(halo_file);
    $fclose(events_file);
  end

  // the test reads the logs while the simulation runs
  always @(flush) begin
    $fflush(lanes_file);
    $fflush(halo_file);
    $fflush(events_file);
  end

endmodule
