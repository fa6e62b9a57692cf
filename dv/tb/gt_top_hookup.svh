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
  logic [NUM_TT_LANES-1:0][LINK_WORD_W-1:0] tt_data;
  logic [NUM_LANES-1:0] tt_valid;
  logic [127:0] m_axis_tdata;
  logic [15:0] m_axis_tkeep;
  logic m_axis_tlast;
  logic m_axis_tvalid;
  logic [LDQ_WORD_W-1:0] ldq_axis_tdata;
  logic ldq_axis_tlast;
  logic ldq_axis_tvalid;
  logic ldq_axis_tready;
  logic [2:0] throttle;
  logic tp_valid;
  logic [CAL_AMP_W-1:0] tp_amplitude;
  logic [NUM_TOWERS-1:0] tp_tower_mask;

  // halo ports, driven by the neighbour tiles
  logic halo_load = 1'b0;
  logic [NUM_HALO_PORTS-1:0] halo_in_valid;
  logic [NUM_HALO_PORTS-1:0][BUNCH_W-1:0] halo_in_stamp;
  logic [NUM_HALO_PORTS-1:0][HALO_EDGE_MAX-1:0] halo_in_edge;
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
      .halo_n_in_valid_i  (halo_in_valid[HALO_N]),
      .halo_n_in_stamp_i  (halo_in_stamp[HALO_N]),
      .halo_n_in_edge_i   (halo_in_edge[HALO_N]),
      .halo_ne_in_valid_i (halo_in_valid[HALO_NE]),
      .halo_ne_in_stamp_i (halo_in_stamp[HALO_NE]),
      .halo_ne_in_edge_i  (halo_in_edge[HALO_NE][0]),
      .halo_e_in_valid_i  (halo_in_valid[HALO_E]),
      .halo_e_in_stamp_i  (halo_in_stamp[HALO_E]),
      .halo_e_in_edge_i   (halo_in_edge[HALO_E][HALO_EDGE_EW-1:0]),
      .halo_se_in_valid_i (halo_in_valid[HALO_SE]),
      .halo_se_in_stamp_i (halo_in_stamp[HALO_SE]),
      .halo_se_in_edge_i  (halo_in_edge[HALO_SE][0]),
      .halo_s_in_valid_i  (halo_in_valid[HALO_S]),
      .halo_s_in_stamp_i  (halo_in_stamp[HALO_S]),
      .halo_s_in_edge_i   (halo_in_edge[HALO_S]),
      .halo_sw_in_valid_i (halo_in_valid[HALO_SW]),
      .halo_sw_in_stamp_i (halo_in_stamp[HALO_SW]),
      .halo_sw_in_edge_i  (halo_in_edge[HALO_SW][0]),
      .halo_w_in_valid_i  (halo_in_valid[HALO_W]),
      .halo_w_in_stamp_i  (halo_in_stamp[HALO_W]),
      .halo_w_in_edge_i   (halo_in_edge[HALO_W][HALO_EDGE_EW-1:0]),
      .halo_nw_in_valid_i (halo_in_valid[HALO_NW]),
      .halo_nw_in_stamp_i (halo_in_stamp[HALO_NW]),
      .halo_nw_in_edge_i  (halo_in_edge[HALO_NW][0]),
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
      .ldq_axis_tdata     (ldq_axis_tdata),
      .ldq_axis_tlast     (ldq_axis_tlast),
      .ldq_axis_tvalid    (ldq_axis_tvalid),
      .ldq_axis_tready    (ldq_axis_tready),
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
      .irq_o              (irq),
      .tp_valid_o         (tp_valid),
      .tp_amplitude_o     (tp_amplitude),
      .tp_tower_mask_o    (tp_tower_mask)
  );

  gt_halo_model #(
      .PATH(PATH)
  ) u_neighbours (
      .clk      (clk),
      .load     (halo_load),
      .flush    (log_flush),
      .cycle    (cycle),
      .out_valid(halo_out_valid),
      .out_stamp(halo_out_stamp),
      .out_edge (halo_out_edge),
      .in_valid (halo_in_valid),
      .in_stamp (halo_in_stamp),
      .in_edge  (halo_in_edge)
  );

  gt_tp_monitor u_test_pulse (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (log_flush),
      .cycle        (cycle),
      .fc_strobe    (fc_strobe),
      .tp_valid     (tp_valid),
      .tp_amplitude (tp_amplitude),
      .tp_tower_mask(tp_tower_mask)
  );
