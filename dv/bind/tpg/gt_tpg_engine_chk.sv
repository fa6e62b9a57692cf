module gt_tpg_engine_chk
  import gt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic valid_s1,
    input logic valid_s2,
    input logic valid_s5,
    input logic ctl_engine_load_map
);

  localparam int unsigned SlotW = $clog2(SLOTS_PER_ENGINE);

  logic [SlotW-1:0] map_shifts_q;
  logic [SlotW-1:0] raw_shifts_q;
  logic [SlotW-1:0] filt_shifts_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_shifts_q  <= '0;
      raw_shifts_q  <= '0;
      filt_shifts_q <= '0;
    end else begin
      map_shifts_q  <= ctl_engine_load_map ? '0 : map_shifts_q + SlotW'(valid_s1);
      raw_shifts_q  <= raw_shifts_q + SlotW'(valid_s2);
      filt_shifts_q <= filt_shifts_q + SlotW'(valid_s5);
    end
  end

  // a ring that rotates by anything but whole sweeps loses its slot order
  map_whole_sweeps_a :
  assert property (@(posedge clk) disable iff (!rst_n) !valid_s1 |-> map_shifts_q == '0);

  // the map is loaded only with slot 0 at the head of the ring
  map_load_at_home_a :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_engine_load_map |->
      (!valid_s1 && map_shifts_q == '0) ||
      (valid_s1 && map_shifts_q == SlotW'(SLOTS_PER_ENGINE - 1)));

  raw_whole_sweeps_a :
  assert property (@(posedge clk) disable iff (!rst_n) !valid_s2 |-> raw_shifts_q == '0);

  filt_whole_sweeps_a :
  assert property (@(posedge clk) disable iff (!rst_n) !valid_s5 |-> filt_shifts_q == '0);

endmodule

bind gt_tpg_engine gt_tpg_engine_chk u_gt_tpg_engine_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .valid_s1           (valid_s1),
    .valid_s2           (valid_s2),
    .valid_s5           (valid_s5),
    .ctl_engine_load_map(ctl_engine_load_map)
);
