module gt_crc_tb (
    input  logic [ 15:0] crc16_in,
    input  logic [ 31:0] data32,
    input  logic [ 15:0] data16,
    input  logic [ 31:0] crc32_in,
    input  logic [127:0] data128,
    output logic [ 15:0] crc16_w32_out,
    output logic [ 15:0] crc16_w16_out,
    output logic [ 31:0] crc32_w128_out,
    output logic [ 31:0] crc32_w128_final,
    output logic [ 31:0] crc32_w32_out,
    output logic [ 31:0] crc32_w32_final
);

  gt_crc16_w32 u_crc16_w32 (
      .crc_in (crc16_in),
      .data   (data32),
      .crc_out(crc16_w32_out)
  );

  gt_crc16_w16 u_crc16_w16 (
      .crc_in (crc16_in),
      .data   (data16),
      .crc_out(crc16_w16_out)
  );

  gt_crc32_w128 u_crc32_w128 (
      .crc_in   (crc32_in),
      .data     (data128),
      .crc_out  (crc32_w128_out),
      .crc_final(crc32_w128_final)
  );

  gt_crc32_w32 u_crc32_w32 (
      .crc_in   (crc32_in),
      .data     (data32),
      .crc_out  (crc32_w32_out),
      .crc_final(crc32_w32_final)
  );

endmodule
