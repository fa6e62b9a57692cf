module gt_ldq_m80_fv
  import gt_pkg::*;
#(
    // 0 compares the outputs alone, for the search from reset
    parameter bit CHECK_STATE = 1,
    // 1 where the proof cuts the read data of the buffer macros
    parameter bit RAM_CUT     = 1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic        [BEAT_W-1:0] axis_tdata,
    input logic                     axis_tlast,
    input logic                     axis_tvalid,
    input logic                     axis_tready,
    input gt_ldq_cfg_t              cfg,
    input logic                     cfg_write,
    input logic                     port_tready
);

  localparam int unsigned Pairs = LDQ_BUFFER_BEATS / 2;
  localparam int unsigned PairW = $clog2(Pairs);
  localparam int unsigned PairCountW = PairW + 1;
  localparam int unsigned RowW = 2 * BEAT_W;
  localparam int unsigned WordW = $clog2(RowW / LDQ_WORD_W);
  localparam int unsigned MacroRows = 2;
  localparam int unsigned MacroAddrW = 8;

  typedef struct packed {
    logic [LDQ_WORD_W-1:0] tdata;
    logic                  tlast;
    logic                  tvalid;
    logic [LDQ_FILL_W-1:0] fill;
    logic                  copied;
    logic                  dropped;
  } outputs_t;

  outputs_t product;
  outputs_t mutant;

  // product unit
  gt_ldq u_product (
      .clk              (clk),
      .rst_n            (rst_n),
      .axis_ldq_tdata   (axis_tdata),
      .axis_ldq_tlast   (axis_tlast),
      .axis_ldq_tvalid  (axis_tvalid),
      .axis_ldq_tready  (axis_tready),
      .csr_ldq_cfg      (cfg),
      .csr_ldq_cfg_write(cfg_write),
      .ldq_axis_tdata   (product.tdata),
      .ldq_axis_tlast   (product.tlast),
      .ldq_axis_tvalid  (product.tvalid),
      .ldq_axis_tready  (port_tready),
      .ldq_csr_fill     (product.fill),
      .ldq_csr_copied   (product.copied),
      .ldq_csr_dropped  (product.dropped)
  );

  // mutated copy, same inputs
  gt_ldq_m80 u_mutant (
      .clk              (clk),
      .rst_n            (rst_n),
      .axis_ldq_tdata   (axis_tdata),
      .axis_ldq_tlast   (axis_tlast),
      .axis_ldq_tvalid  (axis_tvalid),
      .axis_ldq_tready  (axis_tready),
      .csr_ldq_cfg      (cfg),
      .csr_ldq_cfg_write(cfg_write),
      .ldq_axis_tdata   (mutant.tdata),
      .ldq_axis_tlast   (mutant.tlast),
      .ldq_axis_tvalid  (mutant.tvalid),
      .ldq_axis_tready  (port_tready),
      .ldq_csr_fill     (mutant.fill),
      .ldq_csr_copied   (mutant.copied),
      .ldq_csr_dropped  (mutant.dropped)
  );

  // every register of the unit but the tap valid flag and the buffer words
  typedef struct packed {
    logic                      expect_header;
    logic                      tap_header;
    logic                      tap_last;
    logic [BEAT_W-1:0]         tap_data;
    logic                      read_slot;
    logic [LDQ_PRESCALE_W-1:0] prescale_left;
    logic                      copying;
    logic                      odd;
    logic [PairW-1:0]          left;
    logic                      free_valid;
    logic [PairCountW-1:0]     fill;
    logic [PairCountW-1:0]     room;
    logic                      copied;
    logic                      dropped;
    logic [BEAT_W-1:0]         half;
    logic [1:0][RowW-1:0]      entry;
    logic [1:0][1:0]           entry_end;
    logic                      push_sel;
    logic                      pop_sel;
    logic [1:0]                count;
    logic [PairW:0]            written;
    logic [PairW:0]            read;
    logic                      fetch;
    logic                      next_valid;
    logic [RowW-1:0]           next;
    logic [1:0]                next_end;
    logic [RowW-1:0]           current;
    logic                      current_valid;
    logic [1:0]                current_end;
    logic [WordW-1:0]          word;
    logic                      out_valid;
    logic [LDQ_WORD_W-1:0]     out_data;
    logic                      out_last;
    logic                      out_pair_last;
    logic                      row_read;
  } ldq_state_t;

  // one access of a buffer macro
  typedef struct packed {
    logic                  ce;
    logic                  we;
    logic [MacroAddrW-1:0] addr;
    logic [RowW-1:0]       wdata;
  } macro_in_t;

  ldq_state_t                           product_state;
  ldq_state_t                           mutant_state;
  logic       [    Pairs-1:0][     1:0] product_end;
  logic       [    Pairs-1:0][     1:0] mutant_end;
  macro_in_t  [MacroRows-1:0]           product_macro_in;
  macro_in_t  [MacroRows-1:0]           mutant_macro_in;
  logic       [MacroRows-1:0][RowW-1:0] product_macro_out;
  logic       [MacroRows-1:0][RowW-1:0] mutant_macro_out;

  assign product_state = '{
          expect_header: u_product.expect_header_q,
          tap_header: u_product.tap_header_q,
          tap_last: u_product.tap_last_q,
          tap_data: u_product.tap_data_q,
          read_slot: u_product.read_slot_q,
          prescale_left: u_product.u_admit.prescale_left_q,
          copying: u_product.u_admit.copying_q,
          odd: u_product.u_admit.odd_q,
          left: u_product.u_admit.left_q,
          free_valid: u_product.u_admit.free_valid_q,
          fill: u_product.u_admit.fill_q,
          room: u_product.u_admit.room_q,
          copied: u_product.u_admit.copied_q,
          dropped: u_product.u_admit.dropped_q,
          half: u_product.u_writer.half_q,
          entry: {u_product.u_writer.entry_q[1], u_product.u_writer.entry_q[0]},
          entry_end: {u_product.u_writer.entry_end_q[1], u_product.u_writer.entry_end_q[0]},
          push_sel: u_product.u_writer.push_sel_q,
          pop_sel: u_product.u_writer.pop_sel_q,
          count: u_product.u_writer.count_q,
          written: u_product.u_writer.written_q,
          read: u_product.u_reader.read_q,
          fetch: u_product.u_reader.fetch_q,
          next_valid: u_product.u_reader.next_valid_q,
          next: u_product.u_reader.next_q,
          next_end: u_product.u_reader.next_end_q,
          current: u_product.u_reader.current_q,
          current_valid: u_product.u_reader.current_valid_q,
          current_end: u_product.u_reader.current_end_q,
          word: u_product.u_reader.word_q,
          out_valid: u_product.u_reader.out_valid_q,
          out_data: u_product.u_reader.out_data_q,
          out_last: u_product.u_reader.out_last_q,
          out_pair_last: u_product.u_reader.out_pair_last_q,
          row_read: u_product.u_ram.g_macros.row_read_q
      };

  assign mutant_state = '{
          expect_header: u_mutant.expect_header_q,
          tap_header: u_mutant.tap_header_q,
          tap_last: u_mutant.tap_last_q,
          tap_data: u_mutant.tap_data_q,
          read_slot: u_mutant.read_slot_q,
          prescale_left: u_mutant.u_admit.prescale_left_q,
          copying: u_mutant.u_admit.copying_q,
          odd: u_mutant.u_admit.odd_q,
          left: u_mutant.u_admit.left_q,
          free_valid: u_mutant.u_admit.free_valid_q,
          fill: u_mutant.u_admit.fill_q,
          room: u_mutant.u_admit.room_q,
          copied: u_mutant.u_admit.copied_q,
          dropped: u_mutant.u_admit.dropped_q,
          half: u_mutant.u_writer.half_q,
          entry: {u_mutant.u_writer.entry_q[1], u_mutant.u_writer.entry_q[0]},
          entry_end: {u_mutant.u_writer.entry_end_q[1], u_mutant.u_writer.entry_end_q[0]},
          push_sel: u_mutant.u_writer.push_sel_q,
          pop_sel: u_mutant.u_writer.pop_sel_q,
          count: u_mutant.u_writer.count_q,
          written: u_mutant.u_writer.written_q,
          read: u_mutant.u_reader.read_q,
          fetch: u_mutant.u_reader.fetch_q,
          next_valid: u_mutant.u_reader.next_valid_q,
          next: u_mutant.u_reader.next_q,
          next_end: u_mutant.u_reader.next_end_q,
          current: u_mutant.u_reader.current_q,
          current_valid: u_mutant.u_reader.current_valid_q,
          current_end: u_mutant.u_reader.current_end_q,
          word: u_mutant.u_reader.word_q,
          out_valid: u_mutant.u_reader.out_valid_q,
          out_data: u_mutant.u_reader.out_data_q,
          out_last: u_mutant.u_reader.out_last_q,
          out_pair_last: u_mutant.u_reader.out_pair_last_q,
          row_read: u_mutant.u_ram.g_macros.row_read_q
      };

  // end-of-fragment bits beside the buffer
  for (genvar pair = 0; pair < Pairs; pair++) begin : g_end
    assign product_end[pair] = u_product.end_q[pair];
    assign mutant_end[pair]  = u_mutant.end_q[pair];
  end

  // ports of the two buffer macros of each unit
  for (genvar row = 0; row < MacroRows; row++) begin : g_macro
    assign product_macro_in[row] = '{
            ce: u_product.u_ram.g_macros.g_row[row].g_col[0].g_256x256.u_macro.ce_in,
            we: u_product.u_ram.g_macros.g_row[row].g_col[0].g_256x256.u_macro.we_in,
            addr: u_product.u_ram.g_macros.g_row[row].g_col[0].g_256x256.u_macro.addr_in,
            wdata: u_product.u_ram.g_macros.g_row[row].g_col[0].g_256x256.u_macro.wd_in
        };
    assign mutant_macro_in[row] = '{
            ce: u_mutant.u_ram.g_macros.g_row[row].g_col[0].g_256x256.u_macro.ce_in,
            we: u_mutant.u_ram.g_macros.g_row[row].g_col[0].g_256x256.u_macro.we_in,
            addr: u_mutant.u_ram.g_macros.g_row[row].g_col[0].g_256x256.u_macro.addr_in,
            wdata: u_mutant.u_ram.g_macros.g_row[row].g_col[0].g_256x256.u_macro.wd_in
        };
    assign product_macro_out[row] = u_product.u_ram.g_macros.g_row[row].g_col[0].g_256x256.u_macro.rd_out;
    assign mutant_macro_out[row] = u_mutant.u_ram.g_macros.g_row[row].g_col[0].g_256x256.u_macro.rd_out;
  end

  // both copies power up alike and start in reset
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;

  always @(*) begin
    if (!started_q) begin
      assume (!rst_n);
      assume (mutant_state == product_state);
      assume (mutant_end == product_end);
    end
  end

  // every output in every cycle
  always @(*) begin
    assert (mutant == product);
  end

  // The read data of the macros is cut in the proof and is free in every
  // cycle. A macro is a plain synchronous RAM, so while the two copies of
  // it have powered up alike and seen the same accesses in every earlier
  // cycle, they read the same word. The lemmas below show the accesses equal.
  logic macro_same_q = 1'b1;
  always_ff @(posedge clk) macro_same_q <= macro_same_q && mutant_macro_in == product_macro_in;

  if (RAM_CUT) begin : g_cut
    always @(*) begin
      if (macro_same_q) begin
        assume (mutant_macro_out == product_macro_out);
      end
    end
  end

  // Lemmas for the induction. The mutant's tap valid flag is set in reset
  // and in the first cycle after it, while the product's is clear. It is
  // read only with the header flag, which reset clears, or while a copy is
  // in progress, which reset ends, so it may differ only while both are
  // clear.
  logic tap_valid_free;
  assign tap_valid_free = !u_product.tap_header_q && !u_product.u_admit.copying_q;

  if (CHECK_STATE) begin : g_state
    always @(*) begin
      assert (mutant_state == product_state);
      assert (mutant_end == product_end);
      assert (mutant_macro_in == product_macro_in);
      assert (macro_same_q);
      assert (u_mutant.tap_valid_q == u_product.tap_valid_q || tap_valid_free);
    end
  end

endmodule
