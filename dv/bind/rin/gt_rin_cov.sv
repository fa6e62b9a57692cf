module gt_rin_cov
  import gt_pkg::*;
// verilator lint_off UNUSEDSIGNAL
// a cover module reads only the fields that its points watch
(
    input logic           clk,
    input logic           rst_n,
    input gt_slot_bcast_t l1b_rin_bcast,
    input logic           l1b_rin_bcast_valid,
    input gt_close_t      rin_evb_close,
    input logic           rin_evb_close_valid,
    input gt_rl_events_t  rin_csr_events
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [NUM_SLOTS-1:0][1:0] mode_q;

  // suppression mode of every slot, from its broadcast
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= '0;
    end else if (l1b_rin_bcast_valid) begin
      mode_q[l1b_rin_bcast.slot] <= l1b_rin_bcast.zs_mode;
    end
  end

  // slot close status
  c_close_ok :
  cover property (rin_evb_close_valid && rin_evb_close.status == CLOSE_OK);
  c_close_missing :
  cover property (rin_evb_close_valid && rin_evb_close.status == CLOSE_MISSING);
  c_close_timeout :
  cover property (rin_evb_close_valid && rin_evb_close.status == CLOSE_TIMEOUT);
  c_close_error :
  cover property (rin_evb_close_valid && rin_evb_close.status == CLOSE_ERROR);

  // suppression modes and the force mask
  c_zs_mode_off :
  cover property (l1b_rin_bcast_valid && l1b_rin_bcast.zs_mode == 2'd0);
  c_zs_mode_global :
  cover property (l1b_rin_bcast_valid && l1b_rin_bcast.zs_mode == 2'd1);
  c_zs_mode_selective :
  cover property (l1b_rin_bcast_valid && l1b_rin_bcast.zs_mode[1]);
  c_zs_forced_channel :
  cover property (rin_evb_close_valid && rin_evb_close.status == CLOSE_OK && mode_q[rin_evb_close.slot] != 2'd0
                  && rin_evb_close.forced_count != '0);

  // derandomizer reads
  c_derand_single :
  cover property (rin_csr_events.derand_single);
  c_derand_double :
  cover property (rin_csr_events.derand_double);

endmodule

bind gt_rin gt_rin_cov u_gt_rin_cov (
    .clk                (clk),
    .rst_n              (rst_n),
    .l1b_rin_bcast      (l1b_rin_bcast),
    .l1b_rin_bcast_valid(l1b_rin_bcast_valid),
    .rin_evb_close      (rin_evb_close),
    .rin_evb_close_valid(rin_evb_close_valid),
    .rin_csr_events     (rin_csr_events)
);
