module gt_bxa_hist_chk
  import gt_bxa_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 ram_read,
    input logic                 ram_write,
    input logic                 capture,
    input logic                 active_q,
    input logic                 valid_s9_q,
    input logic [HistPassW-1:0] pass_s9,
    input logic [HistPassW-1:0] run_orbits
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // one read and one write per capture, in different cycles of the single port
  ram_port_a :
  assert property (!(ram_read && ram_write))
  else $error("histogram ram read and written in one cycle");

  // capture history, bit k set when a capture came k + 1 cycles ago
  logic [11:0] capture_history_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_history_q <= '0;
    end else begin
      capture_history_q <= {capture_history_q[10:0], capture};
    end
  end

  // The pass number keeps only the low bits of the orbit count. It stays
  // within -1 to the run length because the run ends at its first capture
  // past the last pass.
  pass_range_a :
  assert property (active_q && valid_s9_q |-> pass_s9 == '1 || pass_s9 <= run_orbits)
  else $error("histogram pass number out of range");

  ram_read_slot_a :
  assert property (ram_read |-> capture_history_q[9])
  else $error("histogram read away from its slot");

  ram_write_slot_a :
  assert property (ram_write |-> capture_history_q[11])
  else $error("histogram write away from its slot");

endmodule

bind gt_bxa_hist gt_bxa_hist_chk u_gt_bxa_hist_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .ram_read  (ram_read),
    .ram_write (update_s12_q),
    .capture   (capture),
    .active_q  (active_q),
    .valid_s9_q(valid_s9_q),
    .pass_s9   (pass_s9),
    .run_orbits(run_orbits)
);
