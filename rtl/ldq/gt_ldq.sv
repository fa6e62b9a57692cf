module gt_ldq
  import gt_pkg::*;
#(
    parameter int unsigned BUFFER_BEATS = LDQ_BUFFER_BEATS
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // main stream tap
    input  logic        [    BEAT_W-1:0] axis_ldq_tdata,
    input  logic                         axis_ldq_tlast,
    input  logic                         axis_ldq_tvalid,
    input  logic                         axis_ldq_tready,
    // settings
    input  gt_ldq_cfg_t                  csr_ldq_cfg,
    input  logic                         csr_ldq_cfg_write,
    // local port
    output logic        [LDQ_WORD_W-1:0] ldq_axis_tdata,
    output logic                         ldq_axis_tlast,
    output logic                         ldq_axis_tvalid,
    input  logic                         ldq_axis_tready,
    // status and counter events
    output logic        [LDQ_FILL_W-1:0] ldq_csr_fill,
    output logic                         ldq_csr_copied,
    output logic                         ldq_csr_dropped
);

  localparam int unsigned Pairs = BUFFER_BEATS / 2;
  localparam int unsigned PairW = $clog2(Pairs);
  localparam int unsigned RowW = 2 * BEAT_W;
  localparam int unsigned MacroDepth = 256;

  logic              take;
  logic              expect_header_q;
  logic              tap_valid_q;
  logic              tap_header_q;
  logic              tap_last_q;
  logic [BEAT_W-1:0] tap_data_q;

  logic              admit_writer_keep;
  logic              admit_writer_odd;
  logic [ PairW+1:0] admit_fill;
  logic              admit_copied;
  logic              admit_dropped;

  logic              writer_ram_request;
  logic              ram_writer_grant;
  logic [ PairW-1:0] writer_ram_pair;
  logic [  RowW-1:0] writer_ram_data;
  logic [       1:0] writer_ram_end;
  logic [   PairW:0] writer_reader_written;

  logic              read_slot_q;
  logic              reader_ram_read;
  logic [ PairW-1:0] reader_ram_pair;
  logic [       1:0] ram_reader_end;
  logic [  RowW-1:0] ram_reader_data;
  logic              reader_admit_release;
  logic [       1:0] end_q                 [Pairs];

  if (BUFFER_BEATS != 2 ** (PairW + 1) || PairW + 2 > LDQ_FILL_W) begin : g_size_check
    $error("gt_ldq: BUFFER_BEATS must be a power of two that the fill port can count");
  end

  // stream tap, a beat is copied as it was transferred
  assign take = axis_ldq_tvalid && axis_ldq_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_header_q <= 1'b1;
      tap_valid_q     <= 1'b0;
      tap_header_q    <= 1'b0;
      tap_last_q      <= 1'b0;
    end else begin
      tap_valid_q <= take;
      if (take) begin
        expect_header_q <= axis_ldq_tlast;
        tap_header_q    <= expect_header_q;
        tap_last_q      <= axis_ldq_tlast;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      tap_data_q <= axis_ldq_tdata;
    end
  end

  // selection, admission and fill
  // verilator lint_off UNUSEDSIGNAL
  gt_frag_header_t tap_header;  // type, length and calibration bit only
  // verilator lint_on UNUSEDSIGNAL

  assign tap_header = tap_data_q;

  gt_ldq_admit #(
      .BUFFER_BEATS(BUFFER_BEATS)
  ) u_admit (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tap_admit_valid     (tap_valid_q),
      .tap_admit_header    (tap_header_q),
      .tap_admit_last      (tap_last_q),
      .tap_admit_type      (tap_header.event_type),
      .tap_admit_cal       (tap_header.status.calibration),
      .tap_admit_length    (tap_header.length),
      .csr_ldq_cfg         (csr_ldq_cfg),
      .csr_ldq_cfg_write   (csr_ldq_cfg_write),
      .admit_writer_keep   (admit_writer_keep),
      .admit_writer_odd    (admit_writer_odd),
      .reader_admit_release(reader_admit_release),
      .admit_fill          (admit_fill),
      .admit_copied        (admit_copied),
      .admit_dropped       (admit_dropped)
  );

  assign ldq_csr_fill    = LDQ_FILL_W'(admit_fill);
  assign ldq_csr_copied  = admit_copied;
  assign ldq_csr_dropped = admit_dropped;

  // pairs of beats
  gt_ldq_writer #(
      .BUFFER_BEATS(BUFFER_BEATS)
  ) u_writer (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tap_writer_data      (tap_data_q),
      .tap_writer_last      (tap_last_q),
      .admit_writer_keep    (admit_writer_keep),
      .admit_writer_odd     (admit_writer_odd),
      .writer_ram_request   (writer_ram_request),
      .ram_writer_grant     (ram_writer_grant),
      .writer_ram_pair      (writer_ram_pair),
      .writer_ram_data      (writer_ram_data),
      .writer_ram_end       (writer_ram_end),
      .writer_reader_written(writer_reader_written)
  );

  // Writes and reads alternate. A read may take only odd cycles, and a write
  // takes every even cycle and each odd cycle without a read, because pairs
  // closed early by trailers come faster than one every two cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_slot_q <= 1'b0;
    end else begin
      read_slot_q <= !read_slot_q;
    end
  end

  assign ram_writer_grant = writer_ram_request && !reader_ram_read;

  gt_ram_sp #(
      .WIDTH      (RowW),
      .DEPTH      (Pairs),
      .MACRO_DEPTH(MacroDepth),
      .MACRO_WIDTH(RowW)
  ) u_ram (
      .clk  (clk),
      .ce   (ram_writer_grant || reader_ram_read),
      .we   (ram_writer_grant),
      .addr (reader_ram_read ? reader_ram_pair : writer_ram_pair),
      .wdata(writer_ram_data),
      .rdata(ram_reader_data)
  );

  // end-of-fragment bits, one per beat, beside the RAM
  always_ff @(posedge clk) begin
    if (ram_writer_grant) begin
      end_q[writer_ram_pair] <= writer_ram_end;
    end
  end

  assign ram_reader_end = end_q[reader_ram_pair];

  // serializer and local port
  gt_ldq_reader #(
      .BUFFER_BEATS(BUFFER_BEATS)
  ) u_reader (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ram_reader_slot      (read_slot_q),
      .writer_reader_written(writer_reader_written),
      .reader_ram_read      (reader_ram_read),
      .reader_ram_pair      (reader_ram_pair),
      .ram_reader_end       (ram_reader_end),
      .ram_reader_data      (ram_reader_data),
      .reader_admit_release (reader_admit_release),
      .ldq_axis_tdata       (ldq_axis_tdata),
      .ldq_axis_tlast       (ldq_axis_tlast),
      .ldq_axis_tvalid      (ldq_axis_tvalid),
      .ldq_axis_tready      (ldq_axis_tready)
  );

endmodule
