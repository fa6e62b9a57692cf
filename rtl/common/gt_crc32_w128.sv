module gt_crc32_w128 (
    input  logic [ 31:0] crc_in,
    input  logic [127:0] data,
    output logic [ 31:0] crc_out,
    output logic [ 31:0] crc_final
);

  localparam int unsigned CrcW = 32;
  localparam int unsigned DataW = 128;
  localparam int unsigned InputW = CrcW + DataW;
  localparam logic [CrcW-1:0] Poly = 32'hedb88320;

  typedef logic [CrcW-1:0][InputW-1:0] matrix_t;

  // Row i selects the bits of {data, crc_in} whose parity is output bit i.
  // The serial form (byte lane 0 first, each byte lsb first) is run once on
  // these masks at elaboration, so synthesis sees one balanced parity tree
  // per output bit instead of a chain 128 steps deep.
  function automatic matrix_t crc_matrix();
    matrix_t state;
    logic [InputW-1:0] feedback;
    for (int bit_index = 0; bit_index < CrcW; bit_index++) begin
      state[bit_index] = InputW'(1) << bit_index;
    end
    for (int index = 0; index < DataW; index++) begin
      feedback = state[0] ^ (InputW'(1) << (CrcW + index));
      for (int bit_index = 0; bit_index < CrcW - 1; bit_index++) begin
        state[bit_index] = state[bit_index+1] ^ (Poly[bit_index] ? feedback : '0);
      end
      state[CrcW-1] = Poly[CrcW-1] ? feedback : '0;
    end
    return state;
  endfunction

  localparam matrix_t Matrix = crc_matrix();

  logic [InputW-1:0] crc_inputs;

  assign crc_inputs = {data, crc_in};

  always_comb begin
    for (int bit_index = 0; bit_index < CrcW; bit_index++) begin
      crc_out[bit_index] = ^(Matrix[bit_index] & crc_inputs);
    end
  end

  assign crc_final = ~crc_out;

endmodule
