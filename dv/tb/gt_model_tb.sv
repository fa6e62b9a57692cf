module gt_model_tb;
  logic clk = 1'b0;
endmodule
