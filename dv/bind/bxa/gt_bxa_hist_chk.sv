module gt_bxa_hist_chk
  import gt_pkg::*;
  import gt_bxa_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   ram_read,
    input logic                   ram_write,
    input logic                   capture,
    input logic                   active_q,
    input logic                   csr_bxa_hist_start,
    input logic                   run_start,
    input logic                   end_s4_q,
    input logic                   end_s5_q,
    input logic                   end_s6_q,
    input logic                   valid_s3_q,
    input logic [  HistPassW-1:0] pass_s3,
    input logic [  HistPassW-1:0] run_orbits,
    input logic                   capture_s1_q,
    input logic [    BUNCH_W-1:0] timing_bunch,
    input logic [ORBIT_LEN_W-1:0] orbit_len,
    input logic                   mask_enable,
    input logic [    BUNCH_W-1:0] mask_start,
    input logic [    BUNCH_W-1:0] mask_length,
    input logic                   masked_s3_q,
    input logic                   update_s4_q,
    input logic [  NUM_LINKS-1:0] occupied_s4_q
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // one read and one write per capture, in different cycles of the single port
  ram_port_a :
  assert property (!(ram_read && ram_write))
  else $error("histogram ram read and written in one cycle");

  // A command abandons the run in progress. Until the next run starts, nothing
  // is active and no end of the abandoned run is in flight.
  logic abandoned_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abandoned_q <= 1'b0;
    end else if (run_start) begin
      abandoned_q <= 1'b0;
    end else if (csr_bxa_hist_start) begin
      abandoned_q <= 1'b1;
    end
  end

  abandoned_idle_a :
  assert property (abandoned_q |-> !active_q && !end_s4_q && !end_s5_q && !end_s6_q)
  else $error("histogram run or its end still in progress after CMD.HIST_START");

  // capture history, bit k set when a capture came k + 1 cycles ago
  logic [5:0] capture_history_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_history_q <= '0;
    end else begin
      capture_history_q <= {capture_history_q[4:0], capture};
    end
  end

  // The pass number keeps only the low bits of the orbit count. It stays
  // within -1 to the run length because the run ends at its first capture
  // past the last pass.
  pass_range_a :
  assert property (active_q && valid_s3_q |-> pass_s3 == '1 || pass_s3 <= run_orbits)
  else $error("histogram pass number out of range");

  ram_read_slot_a :
  assert property (ram_read |-> capture_history_q[3])
  else $error("histogram read away from its slot");

  ram_write_slot_a :
  assert property (ram_write |-> capture_history_q[5])
  else $error("histogram write away from its slot");

  // The histogram mask is recomputed here with a modulo from the settings of the capture
  // cycle. Captures are at least 8 cycles apart, so one register holds the capture that
  // reaches s3 two cycles after its tag. A bunch count at or above a just lowered orbit
  // length is left out, as the window index leaves it unreduced too.
  logic               mask_enable_q;
  logic [BUNCH_W-1:0] mask_start_q;
  logic [BUNCH_W-1:0] mask_length_q;
  logic               mask_expected_q;
  logic               mask_checked_q;
  logic               masked_s4_q;

  always_ff @(posedge clk) begin
    if (capture) begin
      mask_enable_q <= mask_enable;
      mask_start_q  <= mask_start;
      mask_length_q <= mask_length;
    end
    if (capture_s1_q) begin
      mask_checked_q <= ORBIT_LEN_W'(timing_bunch) < orbit_len;
      mask_expected_q <= mask_enable_q
          && ((32'(timing_bunch) + 32'(orbit_len) - 32'(mask_start_q) % 32'(orbit_len))
              % 32'(orbit_len)) < 32'(mask_length_q);
    end
    if (valid_s3_q) begin
      masked_s4_q <= masked_s3_q;
    end
  end

  mask_position_a :
  assert property (valid_s3_q && mask_checked_q |-> masked_s3_q == mask_expected_q)
  else $error("histogram mask differs from (bunch - START) mod N < LENGTH");

  masked_not_occupied_a :
  assert property (update_s4_q && masked_s4_q |-> occupied_s4_q == '0)
  else $error("masked capture counted as occupied");

endmodule

bind gt_bxa_hist gt_bxa_hist_chk u_gt_bxa_hist_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .ram_read          (ram_read),
    .ram_write         (update_s6_q),
    .capture           (capture),
    .active_q          (active_q),
    .csr_bxa_hist_start(csr_bxa_hist_start),
    .run_start         (run_start),
    .end_s4_q          (end_s4_q),
    .end_s5_q          (end_s5_q),
    .end_s6_q          (end_s6_q),
    .valid_s3_q        (valid_s3_q),
    .pass_s3           (pass_s3),
    .run_orbits        (run_orbits),
    .capture_s1_q      (capture_s1_q),
    .timing_bunch      (timing_bunch),
    .orbit_len         (orbit_len),
    .mask_enable       (mask_enable),
    .mask_start        (mask_start),
    .mask_length       (mask_length),
    .masked_s3_q       (masked_s3_q),
    .update_s4_q       (update_s4_q),
    .occupied_s4_q     (occupied_s4_q)
);
