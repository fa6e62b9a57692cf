package gt_lrx_pkg;

  import gt_pkg::*;

  localparam logic [CRC16_W-1:0] CrcPoly = 16'h1021;
  localparam logic [CRC16_W-1:0] CrcInit = 16'hFFFF;

  // words of a frame covered by its CRC
  localparam int unsigned CrcWords = FRAME_WORDS - 1;

  typedef logic [CRC16_W-1:0][CRC16_W-1:0] gt_crc_matrix_t;

  // state of the CRC register after shifting in zero words
  function automatic logic [CRC16_W-1:0] crc_zero_advance(logic [CRC16_W-1:0] state, int words);
    for (int bit_index = 0; bit_index < words * LINK_WORD_W; bit_index++) begin
      state = {state[CRC16_W-2:0], 1'b0} ^ (CrcPoly & {CRC16_W{state[CRC16_W-1]}});
    end
    return state;
  endfunction

  // row r holds the state bits that feed bit r of the advanced state
  function automatic gt_crc_matrix_t crc_advance_matrix(int words);
    gt_crc_matrix_t matrix;
    logic [CRC16_W-1:0] column;
    for (int col = 0; col < CRC16_W; col++) begin
      column = crc_zero_advance(CRC16_W'(1) << col, words);
      for (int row = 0; row < CRC16_W; row++) begin
        matrix[row][col] = column[row];
      end
    end
    return matrix;
  endfunction

endpackage
