module gt_timing_rx_model #(
    parameter int unsigned DEPTH = 16384,
    parameter string       PATH  = "stim"
) (
    input  logic        clk,
    input  logic        load,
    input  logic [31:0] next_cycle,
    output logic [ 3:0] fc_cmd,
    output logic        fc_strobe
);

  localparam logic [31:0] END_MARK = '1;

  // one strobe a line, {cycle, command}, in cycle order
  logic [35:0] strobes[DEPTH];
  int unsigned pointer;

  always @(posedge load) begin
    for (int i = 0; i < DEPTH; i++) strobes[i] = '1;
    $readmemh($sformatf("%s/timing.hex", PATH), strobes);
    pointer = 0;
  end

  initial begin
    for (int i = 0; i < DEPTH; i++) strobes[i] = '1;
    pointer = 0;
    fc_cmd = '0;
    fc_strobe = 1'b0;
  end

  always @(posedge clk) begin
    fc_strobe <= 1'b0;
    fc_cmd <= '0;
    while (pointer < DEPTH && strobes[pointer][35:4] != END_MARK
           && strobes[pointer][35:4] < next_cycle) begin
      $error("timing: strobe at cycle %0d loaded too late", strobes[pointer][35:4]);
      pointer = pointer + 1;
    end
    if (pointer < DEPTH && strobes[pointer][35:4] == next_cycle) begin
      fc_strobe <= 1'b1;
      fc_cmd <= strobes[pointer][3:0];
      pointer = pointer + 1;
    end
  end

endmodule
