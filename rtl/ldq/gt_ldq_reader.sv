module gt_ldq_reader
  import gt_pkg::*;
#(
    parameter  int unsigned BUFFER_BEATS = LDQ_BUFFER_BEATS,
    localparam int unsigned Pairs        = BUFFER_BEATS / 2,
    localparam int unsigned PairW        = $clog2(Pairs),
    localparam int unsigned RowW         = 2 * BEAT_W
) (
    input  logic                  clk,
    input  logic                  rst_n,
    // buffer read port
    input  logic                  ram_reader_slot,
    input  logic [       PairW:0] writer_reader_written,
    output logic                  reader_ram_read,
    output logic [     PairW-1:0] reader_ram_pair,
    input  logic [           1:0] ram_reader_end,
    input  logic [      RowW-1:0] ram_reader_data,
    // pair released
    output logic                  reader_admit_release,
    // local port
    output logic [LDQ_WORD_W-1:0] ldq_axis_tdata,
    output logic                  ldq_axis_tlast,
    output logic                  ldq_axis_tvalid,
    input  logic                  ldq_axis_tready
);

  localparam int unsigned WordsPerPair = RowW / LDQ_WORD_W;
  localparam int unsigned WordW = $clog2(WordsPerPair);
  localparam logic [WordW-1:0] LastWordLow = WordW'(WordsPerPair / 2 - 1);
  localparam logic [WordW-1:0] LastWord = WordW'(WordsPerPair - 1);

  logic [       PairW:0] read_q;
  logic                  fetch_q;
  logic                  next_valid_q;
  logic [      RowW-1:0] next_q;
  logic [           1:0] next_end_q;
  logic                  next_pending;

  logic [      RowW-1:0] current_q;
  logic                  current_valid_q;
  logic [           1:0] current_end_q;
  logic [     WordW-1:0] word_q;
  logic                  word_last;
  logic                  word_tlast;
  logic                  current_done;
  logic                  current_load;

  logic                  out_load;
  logic                  out_valid_q;
  logic [LDQ_WORD_W-1:0] out_data_q;
  logic                  out_last_q;
  logic                  out_pair_last_q;

  // Prefetch. Read data is valid only in the cycle after the read. The
  // current-pair register takes it then when it is free, and the next-pair
  // register otherwise, so a read waits for that register to be empty.
  assign reader_ram_read = ram_reader_slot && read_q != writer_reader_written && !next_valid_q;
  assign reader_ram_pair = read_q[PairW-1:0];
  assign next_pending = next_valid_q || fetch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q       <= '0;
      fetch_q      <= 1'b0;
      next_valid_q <= 1'b0;
      next_end_q   <= '0;
    end else begin
      fetch_q      <= reader_ram_read;
      next_valid_q <= next_pending && !current_load;
      if (reader_ram_read) begin
        read_q     <= read_q + 1'b1;
        next_end_q <= ram_reader_end;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_q) begin
      next_q <= ram_reader_data;
    end
  end

  // serializer, word 0 of the low beat first
  assign out_load = !out_valid_q || ldq_axis_tready;
  assign word_last = word_q == LastWord || (word_q == LastWordLow && current_end_q[0]);
  assign word_tlast = (word_q == LastWord && current_end_q[1])
      || (word_q == LastWordLow && current_end_q[0]);
  assign current_done = current_valid_q && out_load && word_last;
  assign current_load = next_pending && (!current_valid_q || current_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_valid_q <= 1'b0;
      current_end_q   <= '0;
      word_q          <= '0;
    end else begin
      if (current_load) begin
        current_valid_q <= 1'b1;
        current_end_q   <= next_end_q;
        word_q          <= '0;
      end else if (current_done) begin
        current_valid_q <= 1'b0;
      end else if (current_valid_q && out_load) begin
        word_q <= word_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (current_load) begin
      current_q <= next_valid_q ? next_q : ram_reader_data;
    end
  end

  // port register, held until the word is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q     <= 1'b0;
      out_data_q      <= '0;
      out_last_q      <= 1'b0;
      out_pair_last_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= current_valid_q;
      if (current_valid_q) begin
        out_data_q      <= current_q[LDQ_WORD_W*word_q+:LDQ_WORD_W];
        out_last_q      <= word_tlast;
        out_pair_last_q <= word_last;
      end
    end
  end

  // a pair leaves the fill when its last word is taken
  assign reader_admit_release = out_valid_q && ldq_axis_tready && out_pair_last_q;

  assign ldq_axis_tdata = out_data_q;
  assign ldq_axis_tlast = out_last_q;
  assign ldq_axis_tvalid = out_valid_q;

endmodule
