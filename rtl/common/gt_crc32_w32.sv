module gt_crc32_w32 (
    input  logic [31:0] crc_in,
    input  logic [31:0] data,
    output logic [31:0] crc_out,
    output logic [31:0] crc_final
);

  localparam logic [31:0] Poly = 32'hedb88320;

  // reflected: byte lane 0 first, each byte lsb first
  always_comb begin
    crc_out = crc_in;
    for (int index = 0; index < 32; index++) begin
      crc_out = {1'b0, crc_out[31:1]} ^ (Poly & {32{crc_out[0] ^ data[index]}});
    end
  end

  assign crc_final = ~crc_out;

endmodule
