module gt_secded_tb #(
    parameter  int DATA_W = 64,
    localparam int CodeW  = DATA_W + gt_secded_pkg::check_width(DATA_W)
) (
    input  logic [DATA_W-1:0] data_in,
    input  logic [ CodeW-1:0] error_mask,
    output logic [ CodeW-1:0] code,
    output logic [DATA_W-1:0] data_out,
    output logic              single_error,
    output logic              double_error
);

  gt_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data(data_in),
      .code(code)
  );

  gt_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .code        (code ^ error_mask),
      .data        (data_out),
      .single_error(single_error),
      .double_error(double_error)
  );

endmodule
