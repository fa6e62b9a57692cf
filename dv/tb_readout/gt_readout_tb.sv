module gt_readout_tb
  import gt_pkg::*;
#(
    parameter string PATH = "stim"
);

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic stim_load = 1'b0;
  logic [1:0] tl_load = '0;
  logic [1:0] rl_load = '0;
  logic stim_restart = 1'b0;
  logic log_flush = 1'b0;
  logic [31:0] cycle = '0;
  logic [31:0] next_cycle;

  always #1.302 clk = ~clk;

  // an edge on rst_n so that asynchronous resets act before the first clock
  initial #0.1 rst_n = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;
  assign next_cycle = cycle + 1;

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

  // register bus, driven by the test
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // outputs
  logic [NUM_LANES-1:0][LINK_WORD_W-1:0] tt_data;
  logic [NUM_LANES-1:0] tt_valid;
  logic [127:0] m_axis_tdata;
  logic [15:0] m_axis_tkeep;
  logic m_axis_tlast;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [2:0] throttle;

  // stream sink, set by the test
  logic [1:0] sink_mode = 2'd0;
  logic [6:0] sink_stall_percent = '0;
  logic [31:0] sink_seed = 32'h1;
  logic sink_seed_load = 1'b0;

  // halo ports: inputs idle, outputs open
  logic [NUM_HALO_PORTS-1:0] halo_out_valid;
  logic [NUM_HALO_PORTS-1:0][BUNCH_W-1:0] halo_out_stamp;
  wire [NUM_HALO_PORTS-1:0][HALO_EDGE_MAX-1:0] halo_out_edge;
  assign halo_out_edge[HALO_NE][HALO_EDGE_MAX-1:1] = '0;
  assign halo_out_edge[HALO_SE][HALO_EDGE_MAX-1:1] = '0;
  assign halo_out_edge[HALO_SW][HALO_EDGE_MAX-1:1] = '0;
  assign halo_out_edge[HALO_NW][HALO_EDGE_MAX-1:1] = '0;
  assign halo_out_edge[HALO_E][HALO_EDGE_MAX-1:HALO_EDGE_EW] = '0;
  assign halo_out_edge[HALO_W][HALO_EDGE_MAX-1:HALO_EDGE_EW] = '0;

  gt_top u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .tl_data_i          (tl_data),
      .tl_valid_i         (tl_valid),
      .rl_data_i          (rl_data),
      .rl_valid_i         (rl_valid),
      .fc_cmd_i           (fc_cmd),
      .fc_strobe_i        (fc_strobe),
      .halo_n_in_valid_i  (1'b0),
      .halo_n_in_stamp_i  ('0),
      .halo_n_in_edge_i   ('0),
      .halo_ne_in_valid_i (1'b0),
      .halo_ne_in_stamp_i ('0),
      .halo_ne_in_edge_i  ('0),
      .halo_e_in_valid_i  (1'b0),
      .halo_e_in_stamp_i  ('0),
      .halo_e_in_edge_i   ('0),
      .halo_se_in_valid_i (1'b0),
      .halo_se_in_stamp_i ('0),
      .halo_se_in_edge_i  ('0),
      .halo_s_in_valid_i  (1'b0),
      .halo_s_in_stamp_i  ('0),
      .halo_s_in_edge_i   ('0),
      .halo_sw_in_valid_i (1'b0),
      .halo_sw_in_stamp_i ('0),
      .halo_sw_in_edge_i  ('0),
      .halo_w_in_valid_i  (1'b0),
      .halo_w_in_stamp_i  ('0),
      .halo_w_in_edge_i   ('0),
      .halo_nw_in_valid_i (1'b0),
      .halo_nw_in_stamp_i ('0),
      .halo_nw_in_edge_i  ('0),
      .halo_n_out_valid_o (halo_out_valid[HALO_N]),
      .halo_n_out_stamp_o (halo_out_stamp[HALO_N]),
      .halo_n_out_edge_o  (halo_out_edge[HALO_N]),
      .halo_ne_out_valid_o(halo_out_valid[HALO_NE]),
      .halo_ne_out_stamp_o(halo_out_stamp[HALO_NE]),
      .halo_ne_out_edge_o (halo_out_edge[HALO_NE][0]),
      .halo_e_out_valid_o (halo_out_valid[HALO_E]),
      .halo_e_out_stamp_o (halo_out_stamp[HALO_E]),
      .halo_e_out_edge_o  (halo_out_edge[HALO_E][HALO_EDGE_EW-1:0]),
      .halo_se_out_valid_o(halo_out_valid[HALO_SE]),
      .halo_se_out_stamp_o(halo_out_stamp[HALO_SE]),
      .halo_se_out_edge_o (halo_out_edge[HALO_SE][0]),
      .halo_s_out_valid_o (halo_out_valid[HALO_S]),
      .halo_s_out_stamp_o (halo_out_stamp[HALO_S]),
      .halo_s_out_edge_o  (halo_out_edge[HALO_S]),
      .halo_sw_out_valid_o(halo_out_valid[HALO_SW]),
      .halo_sw_out_stamp_o(halo_out_stamp[HALO_SW]),
      .halo_sw_out_edge_o (halo_out_edge[HALO_SW][0]),
      .halo_w_out_valid_o (halo_out_valid[HALO_W]),
      .halo_w_out_stamp_o (halo_out_stamp[HALO_W]),
      .halo_w_out_edge_o  (halo_out_edge[HALO_W][HALO_EDGE_EW-1:0]),
      .halo_nw_out_valid_o(halo_out_valid[HALO_NW]),
      .halo_nw_out_stamp_o(halo_out_stamp[HALO_NW]),
      .halo_nw_out_edge_o (halo_out_edge[HALO_NW][0]),
      .tt_data_o          (tt_data),
      .tt_valid_o         (tt_valid),
      .m_axis_tdata       (m_axis_tdata),
      .m_axis_tkeep       (m_axis_tkeep),
      .m_axis_tlast       (m_axis_tlast),
      .m_axis_tvalid      (m_axis_tvalid),
      .m_axis_tready      (m_axis_tready),
      .throttle_o         (throttle),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .paddr              (paddr),
      .pwdata             (pwdata),
      .pstrb              (pstrb),
      .pprot              (pprot),
      .prdata             (prdata),
      .pready             (pready),
      .pslverr            (pslverr),
      .irq_o              (irq)
  );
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
