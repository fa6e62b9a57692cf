module gt_secded_enc #(
    parameter  int DATA_W = 64,
    localparam int CheckW = gt_secded_pkg::check_width(DATA_W),
    localparam int CodeW  = DATA_W + CheckW
) (
    input  logic [DATA_W-1:0] data,
    output logic [ CodeW-1:0] code
);

  logic [CheckW-1:0] columns[DATA_W];
  logic [CheckW-1:0] check;

  for (genvar index = 0; index < DATA_W; index++) begin : g_column
    localparam int Column = gt_secded_pkg::column(index, CheckW);
    assign columns[index] = CheckW'(Column);
  end

  // check bits: xor of the columns of the set data bits
  always_comb begin
    check = '0;
    for (int index = 0; index < DATA_W; index++) begin
      check ^= columns[index] & {CheckW{data[index]}};
    end
  end

  assign code = {check, data};

endmodule
