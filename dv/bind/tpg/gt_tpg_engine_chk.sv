module gt_tpg_engine_chk
  import gt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic valid_s2,
    input logic valid_s5
);

  localparam int unsigned SlotW = $clog2(SLOTS_PER_ENGINE);

  logic [SlotW-1:0] raw_shifts_q;
  logic [SlotW-1:0] filt_shifts_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_shifts_q  <= '0;
      filt_shifts_q <= '0;
    end else begin
      raw_shifts_q  <= raw_shifts_q + SlotW'(valid_s2);
      filt_shifts_q <= filt_shifts_q + SlotW'(valid_s5);
    end
  end

  // a history that rotates by anything but whole sweeps loses its slot order
  raw_whole_sweeps_a :
  assert property (@(posedge clk) disable iff (!rst_n) !valid_s2 |-> raw_shifts_q == '0);

  filt_whole_sweeps_a :
  assert property (@(posedge clk) disable iff (!rst_n) !valid_s5 |-> filt_shifts_q == '0);

endmodule

bind gt_tpg_engine gt_tpg_engine_chk u_gt_tpg_engine_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .valid_s2(valid_s2),
    .valid_s5(valid_s5)
);
