  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic stim_load = 1'b0;
  logic log_flush = 1'b0;
  logic [31:0] cycle = '0;
  logic [31:0] next_cycle;

  always #1.302 clk = ~clk;

  // an edge on rst_n so that asynchronous resets act before the first clock
  initial #0.1 rst_n = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;
  assign next_cycle = cycle + 1;
