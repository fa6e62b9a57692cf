module gt_top_cov
  import gt_pkg::*;
  import gt_regs_pkg::*;
// verilator lint_off UNUSEDSIGNAL
// a cover module reads only the fields that its points watch
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [      FC_W-1:0] fc_cmd_i,
    input logic                  fc_strobe_i,
    input logic [    BEAT_W-1:0] m_axis_tdata,
    input logic                  m_axis_tlast,
    input logic                  m_axis_tvalid,
    input logic                  m_axis_tready,
    input logic [           2:0] throttle_o,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [          15:0] paddr,
    input logic [          31:0] prdata,
    input logic                  pready,
    input logic                  tp_valid_o,
    input logic [ CAL_AMP_W-1:0] tp_amplitude_o,
    input logic [NUM_TOWERS-1:0] tp_tower_mask_o
);

  localparam logic [15:0] SpyFirst = 16'h2000;
  localparam logic [15:0] SpyLast = 16'h3ffc;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic                             taken;
  logic                             header;
  logic                             inside_q;
  gt_event_type_e                   kind;
  gt_frag_header_t                  fields;
  logic                             read_done;
  logic                             l1a_strobe;
  logic                             resync_strobe;
  logic                             fired_q;
  logic            [NUM_TOWERS-1:0] mask_q;
  logic            [           3:0] status_bits;
  logic                             held;
  logic                             two_beat;
  logic                             spy_read;

  // header beats as taken by the sink
  assign taken = m_axis_tvalid && m_axis_tready;
  assign header = taken && !inside_q;
  assign fields = gt_frag_header_t'(m_axis_tdata);
  assign kind = fields.event_type;

  // register reads as they complete
  assign read_done = psel && penable && pready && !pwrite;

  // fast commands at the ports
  assign l1a_strobe = fc_strobe_i && fc_cmd_i[FC_L1A];
  assign resync_strobe = fc_strobe_i && fc_cmd_i[FC_RESYNC];
  assign status_bits = prdata[3:0];

  // output held, two-beat kinds and spy window reads
  assign held = m_axis_tvalid && !m_axis_tready;
  assign two_beat = kind inside {EVENT_EMPTY, EVENT_REJECTED, EVENT_LOST, EVENT_FLUSHED};
  assign spy_read = read_done && paddr >= SpyFirst && paddr <= SpyLast;

  // stream position, held mask, and a pulse with no L1A since
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inside_q <= 1'b0;
      fired_q  <= 1'b0;
      mask_q   <= '0;
    end else begin
      mask_q <= tp_tower_mask_o;
      if (taken) inside_q <= !m_axis_tlast;
      if (tp_valid_o) fired_q <= 1'b1;
      else if (l1a_strobe) fired_q <= 1'b0;
    end
  end

  // calibration fragments
  c_cal_fragment_normal :
  cover property (header && kind == EVENT_NORMAL && fields.status.calibration);
  c_cal_fragment_empty :
  cover property (header && kind == EVENT_EMPTY && fields.status.calibration);

  // test pulses
  c_cal_step_change :
  cover property (tp_valid_o && tp_tower_mask_o != mask_q && mask_q != '0);
  c_cal_resync_pending :
  cover property (resync_strobe && fired_q);

  // sequencer state and counters as software reads them
  c_cal_armed_read :
  cover property (read_done && paddr == CAL_STATUS_ADDR && status_bits[1:0] == 2'b01);
  c_cal_done_read :
  cover property (read_done && paddr == IRQ_STATUS_ADDR && prdata[IRQ_STATUS_CAL_DONE_LSB]);
  c_cal_two_passes_read :
  cover property (read_done && paddr == CAL_STATUS_ADDR && prdata[CAL_STATUS_PASS_LSB+:CAL_STATUS_PASS_W] >= 2);
  c_cal_missed_read :
  cover property (read_done && paddr == CAL_COUNT_B_ADDR && prdata[CAL_COUNT_B_MISSED_LSB+:16] == 1);
  c_cal_missed_twice_read :
  cover property (read_done && paddr == CAL_COUNT_B_ADDR && prdata[CAL_COUNT_B_MISSED_LSB+:16] >= 2);
  c_cal_refused_read :
  cover property (read_done && paddr == CAL_COUNT_B_ADDR && prdata[CAL_COUNT_B_REFUSED_LSB+:16] != 0 &&
                  throttle_o != THROTTLE_FULL);
  c_cal_refused_full_read :
  cover property (read_done && paddr == CAL_COUNT_B_ADDR && prdata[CAL_COUNT_B_REFUSED_LSB+:16] != 0 &&
                  throttle_o == THROTTLE_FULL);


  // descriptors queued behind a held output
  c_l1a_output_held :
  cover property (l1a_strobe && held);
  c_resync_output_held :
  cover property (resync_strobe && held);
  c_two_beat_back_to_back :
  cover property (header && two_beat && $past(header && two_beat, 2));

  // spy window read while the stream moves
  c_spy_read_in_traffic :
  cover property (spy_read && m_axis_tvalid);

endmodule

bind gt_top gt_top_cov u_gt_top_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .fc_cmd_i       (fc_cmd_i),
    .fc_strobe_i    (fc_strobe_i),
    .m_axis_tdata   (m_axis_tdata),
    .m_axis_tlast   (m_axis_tlast),
    .m_axis_tvalid  (m_axis_tvalid),
    .m_axis_tready  (m_axis_tready),
    .throttle_o     (throttle_o),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .paddr          (paddr),
    .prdata         (prdata),
    .pready         (pready),
    .tp_valid_o     (tp_valid_o),
    .tp_amplitude_o (tp_amplitude_o),
    .tp_tower_mask_o(tp_tower_mask_o)
);
