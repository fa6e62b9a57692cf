module gt_ldq_writer
  import gt_pkg::*;
#(
    parameter  int unsigned BUFFER_BEATS = LDQ_BUFFER_BEATS,
    localparam int unsigned Pairs        = BUFFER_BEATS / 2,
    localparam int unsigned PairW        = $clog2(Pairs),
    localparam int unsigned RowW         = 2 * BEAT_W
) (
    input  logic              clk,
    input  logic              rst_n,
    // beats to copy from the tap stage
    input  logic [BEAT_W-1:0] tap_writer_data,
    input  logic              tap_writer_last,
    input  logic              admit_writer_keep,
    input  logic              admit_writer_odd,
    // buffer write port
    output logic              writer_ram_request,
    input  logic              ram_writer_grant,
    output logic [ PairW-1:0] writer_ram_pair,
    output logic [  RowW-1:0] writer_ram_data,
    output logic [       1:0] writer_ram_end,
    // pairs written, with a wrap bit
    output logic [   PairW:0] writer_reader_written
);

  localparam int unsigned Waiting = 2;

  logic              close;
  logic [BEAT_W-1:0] half_q;

  logic [  RowW-1:0] entry_q    [Waiting];
  logic [       1:0] entry_end_q[Waiting];
  logic              push_sel_q;
  logic              pop_sel_q;
  logic [       1:0] count_q;
  logic [   PairW:0] written_q;

  // The even beat of a pair waits here for its partner. A trailer at an even
  // position closes the pair alone, so the copy never waits for the next
  // fragment.
  always_ff @(posedge clk) begin
    if (admit_writer_keep && !admit_writer_odd) begin
      half_q <= tap_writer_data;
    end
  end

  assign close = admit_writer_keep && (admit_writer_odd || tap_writer_last);

  // Two closed pairs wait for their write slots. A pair closed early by a
  // trailer makes two pairs in consecutive cycles, and the writer also takes
  // an odd cycle that the reader leaves free, so two entries are enough.
  always_ff @(posedge clk) begin
    if (close) begin
      entry_q[push_sel_q] <= {tap_writer_data, admit_writer_odd ? half_q : tap_writer_data};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_end_q[0] <= '0;
      entry_end_q[1] <= '0;
    end else if (close) begin
      entry_end_q[push_sel_q] <= {
        admit_writer_odd && tap_writer_last, !admit_writer_odd && tap_writer_last
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_sel_q <= 1'b0;
      pop_sel_q  <= 1'b0;
      count_q    <= '0;
      written_q  <= '0;
    end else begin
      count_q <= count_q + 2'(close) - 2'(ram_writer_grant);
      if (close) begin
        push_sel_q <= !push_sel_q;
      end
      if (ram_writer_grant) begin
        pop_sel_q <= !pop_sel_q;
        written_q <= written_q + 1'b1;
      end
    end
  end

  assign writer_ram_request = count_q != '0;
  assign writer_ram_pair = written_q[PairW-1:0];
  assign writer_ram_data = entry_q[pop_sel_q];
  assign writer_ram_end = entry_end_q[pop_sel_q];
  assign writer_reader_written = written_q;

endmodule
