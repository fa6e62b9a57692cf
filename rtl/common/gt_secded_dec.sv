module gt_secded_dec #(
    parameter  int DATA_W = 64,
    localparam int CheckW = gt_secded_pkg::check_width(DATA_W),
    localparam int CodeW  = DATA_W + CheckW
) (
    input  logic [ CodeW-1:0] code,
    output logic [DATA_W-1:0] data,
    output logic              single_error,
    output logic              double_error
);

  logic [CheckW-1:0] columns  [DATA_W];
  logic [CheckW-1:0] syndrome;
  logic [DATA_W-1:0] flip;

  for (genvar index = 0; index < DATA_W; index++) begin : g_column
    localparam int Column = gt_secded_pkg::column(index, CheckW);
    assign columns[index] = CheckW'(Column);
  end

  always_comb begin
    syndrome = code[CodeW-1:DATA_W];
    for (int index = 0; index < DATA_W; index++) begin
      syndrome ^= columns[index] & {CheckW{code[index]}};
    end
  end

  // a syndrome equal to a data column flips that bit
  for (genvar index = 0; index < DATA_W; index++) begin : g_flip
    assign flip[index] = syndrome == columns[index];
  end

  assign data = code[DATA_W-1:0] ^ flip;

  // An odd syndrome that matches no column comes from three or more flipped
  // bits and is reported as a double error. A check-bit error has a one-hot
  // syndrome and leaves the data alone.
  always_comb begin
    single_error = 1'b0;
    double_error = 1'b0;
    if (syndrome != '0) begin
      if (^syndrome && ((|flip) || ((syndrome & (syndrome - 1'b1)) == '0))) begin
        single_error = 1'b1;
      end else begin
        double_error = 1'b1;
      end
    end
  end

endmodule
