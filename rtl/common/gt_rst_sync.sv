module gt_rst_sync #(
    parameter int STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  logic [STAGES-2:0] sync_q;
  logic              release_q;

  // asserts at once, releases after STAGES rising edges
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q    <= '0;
      release_q <= 1'b0;
    end else begin
      sync_q[0] <= 1'b1;
      for (int stage = 1; stage < STAGES - 1; stage++) begin
        sync_q[stage] <= sync_q[stage-1];
      end
      release_q <= sync_q[STAGES-2];
    end
  end

  assign rst_sync_n = release_q;

endmodule
