module gt_lrx_check
  import gt_pkg::*;
  import gt_lrx_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic [        LINK_WORD_W-1:0]              tl_lrx_data,
    input  logic                                        tl_lrx_valid,
    // frame ending at the word of this cycle
    output logic                                        check_hunt_valid,
    output logic [$clog2(FRAME_WORDS)-1:0]              check_hunt_position,
    output logic                                        check_hunt_good,
    output logic                                        check_hunt_bc0,
    output logic [            BUNCH_W-1:0]              check_hunt_bunch,
    output logic [    STRIPS_PER_LINK-1:0][STRIP_W-1:0] check_hunt_strips
);

  localparam int unsigned PositionW = $clog2(FRAME_WORDS);
  localparam gt_crc_matrix_t Advance = crc_advance_matrix(CrcWords);

  logic [LINK_WORD_W-1:0]              word_q;
  logic                                word_valid_q;
  logic [  PositionW-1:0]              position_q;
  logic [    CRC16_W-1:0]              crc_q;
  logic [   CrcWords-1:0]              marker_q;
  logic [   CrcWords-1:0][STRIP_W-1:0] field_q;
  logic [   CrcWords-1:0][CRC16_W-1:0] advanced_q;

  logic [    CRC16_W-1:0]              crc_next;
  logic [    CRC16_W-1:0]              crc_window;
  logic [    CRC16_W-1:0]              crc_advanced;
  logic                                word_marker;

  // input stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_q <= 1'b0;
    end else begin
      word_valid_q <= tl_lrx_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (tl_lrx_valid) begin
      word_q <= tl_lrx_data;
    end
  end

  // running crc over every word since reset
  gt_crc16_w32 u_crc (
      .crc_in (crc_q),
      .data   (word_q),
      .crc_out(crc_next)
  );

  // The register before word j, advanced over seven zero words, is kept for
  // seven words. The crc is affine, so the crc of the seven words before word
  // k is the register before word k plus the kept value of word k - 7.
  always_comb begin
    for (int row = 0; row < CRC16_W; row++) begin
      crc_advanced[row] = ^((crc_q ^ CrcInit) & Advance[row]);
    end
  end

  assign crc_window  = crc_q ^ advanced_q[CrcWords-1];
  assign word_marker = word_q[LINK_WORD_W-1-:8] == SYNC_MARKER;

  // History, oldest word at the top. The markers reset clear, so a frame that
  // reaches back before reset is bad.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q <= '0;
      crc_q      <= CrcInit;
      marker_q   <= '0;
    end else if (word_valid_q) begin
      position_q <= position_q + 1'b1;
      crc_q      <= crc_next;
      marker_q   <= {marker_q[CrcWords-2:0], word_marker};
    end
  end

  always_ff @(posedge clk) begin
    if (word_valid_q) begin
      field_q    <= {field_q[CrcWords-2:0], word_q[STRIP_W-1:0]};
      advanced_q <= {advanced_q[CrcWords-2:0], crc_advanced};
    end
  end

  // frame words 0 to 5 sit at history depths 6 to 1
  assign check_hunt_valid    = word_valid_q;
  assign check_hunt_position = position_q;
  assign check_hunt_good     = marker_q[CrcWords-1] && (crc_window == word_q[CRC16_W-1:0]);
  assign check_hunt_bc0      = field_q[CrcWords-1][BUNCH_W];
  assign check_hunt_bunch    = field_q[CrcWords-1][BUNCH_W-1:0];

  always_comb begin
    for (int strip = 0; strip < STRIPS_PER_LINK; strip++) begin
      check_hunt_strips[strip] = field_q[CrcWords-2-strip];
    end
  end

endmodule
