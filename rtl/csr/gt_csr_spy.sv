module gt_csr_spy
  import gt_pkg::*;
  import gt_regs_pkg::*;
  import gt_csr_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    // output stream tap
    input  logic         [ BEAT_W-1:0] axis_csr_tdata,
    input  logic                       axis_csr_tlast,
    input  logic                       axis_csr_tvalid,
    input  logic                       axis_csr_tready,
    // control
    input  logic                       ctrl_spy_arm,
    input  logic         [EVENT_W-1:0] ctrl_spy_event,
    output logic                       spy_status_done,
    // register access
    input  logic         [ ADDR_W-1:0] apb_spy_addr,
    input  logic                       apb_spy_read_start,
    output gt_csr_read_t               spy_apb_read,
    output logic                       spy_apb_window_hit,
    output logic         [ DATA_W-1:0] spy_apb_rdata
);

  localparam int unsigned NumMacros = 2;
  localparam int unsigned SpyBeats = 512;
  localparam int unsigned BeatIndexW = $clog2(SpyBeats);
  localparam int unsigned RowW = BeatIndexW - 1;
  localparam int unsigned BeatCountW = BeatIndexW + 1;
  localparam int unsigned WordsPerBeat = BEAT_W / DATA_W;
  localparam int unsigned WordIndexW = $clog2(WordsPerBeat);
  localparam logic [ADDR_W-1:0] WindowBytes = ADDR_W'(SPY_DATA_COUNT * SPY_DATA_STRIDE);
  localparam int unsigned WordOffsetW = BeatIndexW + WordIndexW;
  localparam logic [7:0] HeaderMarker = 8'hF0;

  typedef enum logic [1:0] {
    SPY_IDLE    = 2'd0,
    SPY_ARMED   = 2'd1,
    SPY_CAPTURE = 2'd2
  } spy_state_e;

  logic       [     BEAT_W-1:0]             tap_data_q;
  logic                                     tap_valid_q;
  logic                                     tap_last_q;
  logic                                     tap_header_q;
  logic                                     expect_header_q;
  logic                                     take;

  spy_state_e                               state_q;
  logic                                     header_match;
  logic                                     store;
  logic                                     finish;
  logic       [ BeatCountW-1:0]             beats_q;
  logic                                     done_q;
  logic                                     truncated_q;

  logic                                     write_valid_q;
  logic       [ BeatIndexW-1:0]             write_index_q;
  logic       [     BEAT_W-1:0]             write_data_q;
  logic       [ BeatCountW-1:0]             stored_q;

  logic       [WordOffsetW-1:0]             word_offset;
  logic       [ WordIndexW-1:0]             read_word;
  logic       [ BeatIndexW-1:0]             read_beat;
  logic                                     read_launch;
  logic                                     read_macro_q;
  logic       [ WordIndexW-1:0]             read_word_q;
  logic                                     read_valid_q;
  logic       [  NumMacros-1:0]             macro_written;
  logic       [  NumMacros-1:0][BEAT_W-1:0] macro_rdata;
  logic       [     DATA_W-1:0]             status_word;

  // stream tap, a beat is taken when valid and ready
  assign take = axis_csr_tvalid && axis_csr_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_valid_q     <= 1'b0;
      expect_header_q <= 1'b1;
    end else begin
      tap_valid_q <= take;
      if (take) begin
        expect_header_q <= axis_csr_tlast;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_data_q   <= '0;
      tap_last_q   <= 1'b0;
      tap_header_q <= 1'b0;
    end else if (take) begin
      tap_data_q   <= axis_csr_tdata;
      tap_last_q   <= axis_csr_tlast;
      tap_header_q <= expect_header_q;
    end
  end

  // capture, from the header beat of the selected event
  assign header_match = tap_header_q && tap_data_q[DATA_W-1-:8] == HeaderMarker
      && tap_data_q[EVENT_W-1:0] == ctrl_spy_event;
  assign store = tap_valid_q && !ctrl_spy_arm
      && ((state_q == SPY_ARMED && header_match) || state_q == SPY_CAPTURE);
  assign finish = tap_last_q || beats_q == BeatCountW'(SpyBeats - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= SPY_IDLE;
      beats_q     <= '0;
      done_q      <= 1'b0;
      truncated_q <= 1'b0;
    end else if (ctrl_spy_arm) begin
      state_q     <= SPY_ARMED;
      beats_q     <= '0;
      done_q      <= 1'b0;
      truncated_q <= 1'b0;
    end else if (store) begin
      beats_q <= beats_q + 1'b1;
      if (finish) begin
        state_q     <= SPY_IDLE;
        done_q      <= 1'b1;
        truncated_q <= !tap_last_q;
      end else begin
        state_q <= SPY_CAPTURE;
      end
    end
  end

  assign spy_status_done = store && finish;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= store;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index_q <= '0;
      write_data_q  <= '0;
    end else if (store) begin
      write_index_q <= BeatIndexW'(beats_q);
      write_data_q  <= tap_data_q;
    end
  end

  // Window reads. Beat b is in macro b % 2, so that consecutive beats go to
  // different macros. A read takes its macro for one cycle and the beat
  // meant for it waits one cycle in that macro's pending register, which is
  // free again before the macro's next beat can arrive.
  assign word_offset = WordOffsetW'((apb_spy_addr - SPY_DATA_ADDR) >> 2);
  assign spy_apb_window_hit = apb_spy_addr >= SPY_DATA_ADDR
      && apb_spy_addr < SPY_DATA_ADDR + WindowBytes;
  assign {read_beat, read_word} = word_offset;
  assign read_launch = apb_spy_read_start && spy_apb_window_hit;

  for (genvar macro = 0; macro < NumMacros; macro++) begin : g_macro
    logic              read_here;
    logic              write_here;
    logic              pending_q;
    logic [  RowW-1:0] pending_row_q;
    logic [BEAT_W-1:0] pending_data_q;
    logic              ram_ce;
    logic              ram_we;
    logic [  RowW-1:0] ram_addr;
    logic [BEAT_W-1:0] ram_wdata;

    assign read_here  = read_launch && read_beat[0] == 1'(macro);
    assign write_here = write_valid_q && write_index_q[0] == 1'(macro);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q <= 1'b0;
      end else begin
        pending_q <= write_here && read_here;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_row_q  <= '0;
        pending_data_q <= '0;
      end else if (write_here && read_here) begin
        pending_row_q  <= write_index_q[BeatIndexW-1:1];
        pending_data_q <= write_data_q;
      end
    end

    always_comb begin
      ram_ce = 1'b0;
      ram_we = 1'b0;
      ram_addr = '0;
      ram_wdata = '0;
      if (read_here) begin
        ram_ce   = 1'b1;
        ram_addr = read_beat[BeatIndexW-1:1];
      end else if (pending_q) begin
        ram_ce    = 1'b1;
        ram_we    = 1'b1;
        ram_addr  = pending_row_q;
        ram_wdata = pending_data_q;
      end else if (write_here) begin
        ram_ce    = 1'b1;
        ram_we    = 1'b1;
        ram_addr  = write_index_q[BeatIndexW-1:1];
        ram_wdata = write_data_q;
      end
    end

    assign macro_written[macro] = ram_we;

    gt_ram_sp #(
        .WIDTH      (BEAT_W),
        .DEPTH      (SpyBeats / NumMacros),
        .MACRO_DEPTH(SpyBeats / NumMacros),
        .MACRO_WIDTH(BEAT_W)
    ) u_ram (
        .clk  (clk),
        .ce   (ram_ce),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(ram_wdata),
        .rdata(macro_rdata[macro])
    );
  end

  // beats in the macros, so that a read never returns a word left from before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_q <= '0;
    end else if (ctrl_spy_arm) begin
      stored_q <= '0;
    end else if (|macro_written) begin
      stored_q <= stored_q + BeatCountW'(macro_written[0]) + BeatCountW'(macro_written[1]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_macro_q <= 1'b0;
      read_word_q  <= '0;
      read_valid_q <= 1'b0;
    end else if (read_launch) begin
      read_macro_q <= read_beat[0];
      read_word_q  <= read_word;
      read_valid_q <= BeatCountW'(read_beat) < stored_q;
    end
  end

  assign spy_apb_rdata = read_valid_q ? macro_rdata[read_macro_q][DATA_W*read_word_q+:DATA_W] : '0;

  // SPY_STATUS
  always_comb begin
    status_word = '0;
    status_word[SPY_STATUS_ARMED_LSB] = state_q != SPY_IDLE;
    status_word[SPY_STATUS_DONE_LSB] = done_q;
    status_word[SPY_STATUS_TRUNCATED_LSB] = truncated_q;
    status_word[SPY_STATUS_BEATS_LSB+:SPY_STATUS_BEATS_W] = beats_q;
  end

  assign spy_apb_read.hit = spy_apb_window_hit || apb_spy_addr == SPY_STATUS_ADDR;
  assign spy_apb_read.read_only = 1'b1;
  assign spy_apb_read.data = apb_spy_addr == SPY_STATUS_ADDR ? status_word : '0;

endmodule
