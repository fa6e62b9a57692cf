module gt_trigger_tb
  import gt_pkg::*;
#(
    parameter string PATH = "stim"
);

`include "gt_tb_clock.svh"

  // trigger links and timing receiver
  logic [NUM_LINKS-1:0][LINK_WORD_W-1:0] tl_data;
  logic [NUM_LINKS-1:0] tl_valid;
  logic [FC_W-1:0] fc_cmd;
  logic fc_strobe;

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    gt_tl_phy_model #(
        .LINK(link),
        .PATH(PATH)
    ) u_phy (
        .clk       (clk),
        .load      (stim_load),
        .next_cycle(next_cycle),
        .tl_data   (tl_data[link]),
        .tl_valid  (tl_valid[link])
    );
  end

  gt_timing_rx_model #(
      .PATH(PATH)
  ) u_timing_rx (
      .clk       (clk),
      .load      (stim_load),
      .next_cycle(next_cycle),
      .fc_cmd    (fc_cmd),
      .fc_strobe (fc_strobe)
  );

  // readout links unused
  logic [NUM_LINKS-1:0][LINK_WORD_W-1:0] rl_data = '0;
  logic [NUM_LINKS-1:0] rl_valid = '0;

  logic m_axis_tready = 1'b1;

`include "gt_top_hookup.svh"

  // local-DAQ port always ready
  assign ldq_axis_tready = 1'b1;

  gt_trigger_monitor u_monitor (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (log_flush),
      .cycle        (cycle),
      .tt_data      (tt_data),
      .tt_valid     (tt_valid),
      .halo_valid   (halo_out_valid),
      .halo_stamp   (halo_out_stamp),
      .halo_edge    (halo_out_edge),
      .m_axis_tvalid(m_axis_tvalid),
      .pready       (pready),
      .throttle     (throttle)
  );

endmodule
