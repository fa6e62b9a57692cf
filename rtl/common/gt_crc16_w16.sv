module gt_crc16_w16 (
    input  logic [15:0] crc_in,
    input  logic [15:0] data,
    output logic [15:0] crc_out
);

  localparam logic [15:0] Poly = 16'h1021;

  // bit 15 first
  always_comb begin
    crc_out = crc_in;
    for (int index = 15; index >= 0; index--) begin
      crc_out = {crc_out[14:0], 1'b0} ^ (Poly & {16{crc_out[15] ^ data[index]}});
    end
  end

endmodule
