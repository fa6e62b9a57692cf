module gt_ram_sp #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    parameter int MACRO_DEPTH = 256,
    parameter int MACRO_WIDTH = 128,
    localparam int AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             ce,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  localparam int FlopMaxBits = 4096;
  localparam bit UseMacro = WIDTH * DEPTH > FlopMaxBits;

  if (!UseMacro) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (ce && we) begin
        mem[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (ce && !we) begin
        rdata_q <= mem[addr];
      end
    end

    // The register holds its word in hardware, but the macros promise read data only in the
    // cycle after the read, so simulation shows x and proofs a free value in every other cycle.
    // Proofs define both FORMAL and SYNTHESIS.
`ifdef FORMAL
    logic read_q;
    logic [WIDTH-1:0] free_rdata;  // undriven, so a proof takes any value in every cycle

    always_ff @(posedge clk) begin
      read_q <= ce && !we;
    end

    assign rdata = read_q ? rdata_q : free_rdata;
`elsif SYNTHESIS
    assign rdata = rdata_q;
`else
    logic read_q;

    always_ff @(posedge clk) begin
      read_q <= ce && !we;
    end

    assign rdata = read_q ? rdata_q : 'x;
`endif

  end else begin : g_macros

    localparam int Rows = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int Cols = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int MacroAddrW = $clog2(MACRO_DEPTH);
    localparam int RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int PaddedW = Cols * MACRO_WIDTH;

    logic [PaddedW-1:0] macro_wdata;
    logic [MacroAddrW-1:0] macro_addr;
    logic [RowW-1:0] row_select;
    logic [RowW-1:0] row_read_q;
    logic [PaddedW-1:0] row_rdata[Rows];

    // address split
    assign macro_wdata = PaddedW'(wdata);
    assign macro_addr  = MacroAddrW'(addr);
    if (Rows > 1) begin : g_row_select
      assign row_select = RowW'(addr >> MacroAddrW);
    end else begin : g_one_row
      assign row_select = '0;
    end

    // read row of the last read
    always_ff @(posedge clk) begin
      if (ce && !we) begin
        row_read_q <= row_select;
      end
    end

    always_comb begin
      rdata = row_rdata[0][WIDTH-1:0];
      for (int row = 1; row < Rows; row++) begin
        if (row_read_q == RowW'(row)) begin
          rdata = row_rdata[row][WIDTH-1:0];
        end
      end
    end

    // macro tiles
    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_ce;
      assign row_ce = ce && (row_select == RowW'(row));

      for (genvar col = 0; col < Cols; col++) begin : g_col
        logic [MACRO_WIDTH-1:0] tile_wdata;
        logic [MACRO_WIDTH-1:0] tile_rdata;
        assign tile_wdata = macro_wdata[col*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

        if (MACRO_DEPTH == 256 && MACRO_WIDTH == 256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 128) begin : g_256x128
          fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 64) begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (MACRO_DEPTH == 128 && MACRO_WIDTH == 64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 34) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (MACRO_DEPTH == 512 && MACRO_WIDTH == 8) begin : g_512x8
          fakeram_512x8 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (MACRO_DEPTH == 2048 && MACRO_WIDTH == 39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else begin : g_no_macro
          $error("gt_ram_sp: no macro of this shape");
        end
      end
    end

  end

endmodule
