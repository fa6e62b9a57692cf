module gt_tpg_history #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             engine_history_shift,
    input  logic [WIDTH-1:0] engine_history_next,
    output logic [WIDTH-1:0] history_engine_head
);

  // One entry per slot, rotated once per processed slot. The engine takes its
  // slots in order, so the head always holds the slot being processed.
  logic [DEPTH-1:0][WIDTH-1:0] entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else if (engine_history_shift) begin
      entry_q <= {engine_history_next, entry_q[DEPTH-1:1]};
    end
  end

  assign history_engine_head = entry_q[0];

endmodule
