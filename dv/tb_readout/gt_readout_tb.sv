module gt_readout_tb
  import gt_pkg::*;
#(
    parameter string PATH = "stim"
);

`include "gt_tb_clock.svh"

  logic [1:0] tl_load = '0;
  logic [1:0] rl_load = '0;
  logic stim_restart = 1'b0;

  // trigger links, readout front ends and timing receiver
  logic [NUM_LINKS-1:0][LINK_WORD_W-1:0] tl_data;
  logic [NUM_LINKS-1:0] tl_valid;
  logic [NUM_LINKS-1:0][LINK_WORD_W-1:0] rl_data;
  logic [NUM_LINKS-1:0] rl_valid;
  int unsigned tl_switches[NUM_LINKS];
  int unsigned rl_switches[NUM_LINKS];
  logic [FC_W-1:0] fc_cmd;
  logic fc_strobe;

  // bank changes of the slowest player, read by the test before it refills a bank
  int unsigned tl_switches_min;
  int unsigned rl_switches_min;

  always_comb begin
    tl_switches_min = tl_switches[0];
    rl_switches_min = rl_switches[0];
    for (int link = 1; link < NUM_LINKS; link++) begin
      if (tl_switches[link] < tl_switches_min) tl_switches_min = tl_switches[link];
      if (rl_switches[link] < rl_switches_min) rl_switches_min = rl_switches[link];
    end
  end

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    gt_rl_fe_model #(
        .LINK     (link),
        .MAX_WORDS(8),
        .DEPTH    (4608),
        .PATH     (PATH),
        .PREFIX   ("tl")
    ) u_trigger_link (
        .clk       (clk),
        .restart   (stim_restart),
        .load      (tl_load),
        .next_cycle(next_cycle),
        .rl_data   (tl_data[link]),
        .rl_valid  (tl_valid[link]),
        .switches  (tl_switches[link])
    );

    gt_rl_fe_model #(
        .LINK  (link),
        .PATH  (PATH),
        .PREFIX("rl")
    ) u_front_end (
        .clk       (clk),
        .restart   (stim_restart),
        .load      (rl_load),
        .next_cycle(next_cycle),
        .rl_data   (rl_data[link]),
        .rl_valid  (rl_valid[link]),
        .switches  (rl_switches[link])
    );
  end

  gt_timing_rx_model #(
      .DEPTH(131072),
      .PATH (PATH)
  ) u_timing_rx (
      .clk       (clk),
      .load      (stim_load),
      .next_cycle(next_cycle),
      .fc_cmd    (fc_cmd),
      .fc_strobe (fc_strobe)
  );

  // stream sink, set by the test
  logic [1:0] sink_mode = 2'd0;
  logic [6:0] sink_stall_percent = '0;
  logic [31:0] sink_seed = 32'h1;
  logic sink_seed_load = 1'b0;

  logic m_axis_tready;

  // local-DAQ sink, set by the test
  logic [1:0] ldq_sink_mode = 2'd0;
  logic [6:0] ldq_sink_stall_percent = '0;
  logic [31:0] ldq_sink_seed = 32'h1;
  logic ldq_sink_seed_load = 1'b0;
  logic [31:0] ldq_valid_cycles;

`include "gt_top_hookup.svh"

  gt_axis_sink u_sink (
      .clk          (clk),
      .rst_n        (rst_n),
      .cycle        (cycle),
      .flush        (log_flush),
      .mode         (sink_mode),
      .stall_percent(sink_stall_percent),
      .seed         (sink_seed),
      .seed_load    (sink_seed_load),
      .tdata        (m_axis_tdata),
      .tkeep        (m_axis_tkeep),
      .tlast        (m_axis_tlast),
      .tvalid       (m_axis_tvalid),
      .tready       (m_axis_tready)
  );

  gt_ldq_sink u_ldq_sink (
      .clk          (clk),
      .rst_n        (rst_n),
      .cycle        (cycle),
      .flush        (log_flush),
      .mode         (ldq_sink_mode),
      .stall_percent(ldq_sink_stall_percent),
      .seed         (ldq_sink_seed),
      .seed_load    (ldq_sink_seed_load),
      .tdata        (ldq_axis_tdata),
      .tlast        (ldq_axis_tlast),
      .tvalid       (ldq_axis_tvalid),
      .tready       (ldq_axis_tready),
      .valid_cycles (ldq_valid_cycles)
  );

  gt_readout_monitor u_monitor (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (log_flush),
      .cycle        (cycle),
      .tt_valid     (tt_valid),
      .m_axis_tvalid(m_axis_tvalid),
      .pready       (pready),
      .throttle     (throttle)
  );

endmodule
