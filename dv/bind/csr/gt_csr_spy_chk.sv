module gt_csr_spy_chk #(
    parameter int unsigned NUM_MACROS = 2,
    parameter int unsigned BEAT_COUNT_W = 10,
    parameter int unsigned SPY_BEATS = 512
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [  NUM_MACROS-1:0] read_here,
    input logic [  NUM_MACROS-1:0] write_here,
    input logic [  NUM_MACROS-1:0] pending,
    input logic [BEAT_COUNT_W-1:0] beats,
    input logic [BEAT_COUNT_W-1:0] stored
);

  // a held beat is written in the next cycle, before anything else needs its macro
  pending_drains_a :
  assert property (@(posedge clk) disable iff (!rst_n) (pending & (read_here | write_here)) == '0)
  else $error("spy macro asked for a held beat and another access in one cycle");

  beats_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) beats <= BEAT_COUNT_W'(SPY_BEATS))
  else $error("spy beat count past the buffer");

  stored_behind_beats_a :
  assert property (@(posedge clk) disable iff (!rst_n) stored <= beats)
  else $error("more beats written than captured");

endmodule

bind gt_csr_spy gt_csr_spy_chk #(
    .NUM_MACROS  (NumMacros),
    .BEAT_COUNT_W(BeatCountW),
    .SPY_BEATS   (SpyBeats)
) u_gt_csr_spy_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .read_here ({g_macro[1].read_here, g_macro[0].read_here}),
    .write_here({g_macro[1].write_here, g_macro[0].write_here}),
    .pending   ({g_macro[1].pending_q, g_macro[0].pending_q}),
    .beats     (beats_q),
    .stored    (stored_q)
);
