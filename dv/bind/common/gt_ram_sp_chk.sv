module gt_ram_sp_chk #(
    parameter  int DEPTH = 64,
    localparam int AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic             clk,
    input logic             ce,
    input logic             we,
    input logic [AddrW-1:0] addr
);

  // the first edge can come at time zero, before the inputs are driven
  bit started_q;
  always_ff @(posedge clk) started_q <= 1'b1;

  ce_known_a :
  assert property (@(posedge clk) started_q |-> !$isunknown(ce))
  else $error("ram enable unknown");

  access_known_a :
  assert property (@(posedge clk) started_q && ce |-> !$isunknown({we, addr}))
  else $error("ram access with unknown write enable or address");

  if (DEPTH < 2 ** AddrW) begin : g_range
    addr_range_a :
    assert property (@(posedge clk) started_q && ce |-> addr < AddrW'(DEPTH))
    else $error("ram address past the end");
  end

endmodule

bind gt_ram_sp gt_ram_sp_chk #(
    .DEPTH(DEPTH)
) u_gt_ram_sp_chk (
    .clk (clk),
    .ce  (ce),
    .we  (we),
    .addr(addr)
);
