module gt_fifo_sync #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 16,
    parameter int ALMOST_FULL = DEPTH,
    parameter int MACRO_DEPTH = 256,
    parameter int MACRO_WIDTH = 128,
    localparam int CountW = $clog2(DEPTH + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              push,
    input  logic [ WIDTH-1:0] push_data,
    output logic              full,
    output logic              almost_full,
    input  logic              pop,
    output logic [ WIDTH-1:0] pop_data,
    output logic              empty,
    output logic [CountW-1:0] count
);

  localparam int FlopMaxBits = 4096;
  localparam bit UseRam = WIDTH * DEPTH > FlopMaxBits;
  localparam int AddrW = $clog2(DEPTH);

  logic [AddrW-1:0] write_ptr_q;

  // occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (push != pop) begin
      count <= push ? count + 1'b1 : count - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
    end else if (push) begin
      write_ptr_q <= write_ptr_q + 1'b1;
    end
  end

  assign full = count == CountW'(DEPTH);
  assign almost_full = count >= CountW'(ALMOST_FULL);

  if (!UseRam) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];
    logic [AddrW-1:0] read_ptr_q;

    always_ff @(posedge clk) begin
      if (push) begin
        mem[write_ptr_q] <= push_data;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_ptr_q <= '0;
      end else if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
    end

    assign pop_data = mem[read_ptr_q];
    assign empty = count == '0;

  end else begin : g_ram

    // Two single-port banks (even and odd entries) so that a write and a
    // fetch meet in one bank at most once in a row. A three-entry output
    // buffer covers the read latency and keeps pop off the RAM enables.
    localparam int BankDepth = DEPTH / 2;
    localparam int BankAddrW = AddrW - 1;
    localparam int BufferDepth = 3;

    logic              ram_write_q;
    logic [ AddrW-1:0] ram_write_addr_q;
    logic [ WIDTH-1:0] ram_write_data_q;
    logic [CountW-1:0] stored_count_q;
    logic [ AddrW-1:0] fetch_ptr_q;
    logic              fetch;
    logic              fetch_valid_q;
    logic              fetch_bank_q;
    logic [ WIDTH-1:0] bank_rdata       [          2];
    logic [       1:0] buffer_count_q;
    logic [       1:0] fill_slot;
    logic [ WIDTH-1:0] buffer_q         [BufferDepth];

    // write stage
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_write_q <= 1'b0;
      end else begin
        ram_write_q <= push;
      end
    end

    always_ff @(posedge clk) begin
      if (push) begin
        ram_write_addr_q <= write_ptr_q;
        ram_write_data_q <= push_data;
      end
    end

    // fetch when the buffer has room and the write is in the other bank
    assign fetch = (stored_count_q != '0)
        && ((3'(buffer_count_q) + 3'(fetch_valid_q)) < 3'(BufferDepth))
        && !(ram_write_q && (ram_write_addr_q[0] == fetch_ptr_q[0]));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stored_count_q <= '0;
        fetch_ptr_q <= '0;
        fetch_valid_q <= 1'b0;
        fetch_bank_q <= 1'b0;
      end else begin
        stored_count_q <= stored_count_q + CountW'(ram_write_q) - CountW'(fetch);
        fetch_valid_q  <= fetch;
        if (fetch) begin
          fetch_ptr_q  <= fetch_ptr_q + 1'b1;
          fetch_bank_q <= fetch_ptr_q[0];
        end
      end
    end

    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      logic bank_write;
      logic bank_read;
      logic [BankAddrW-1:0] bank_addr;

      assign bank_write = ram_write_q && (ram_write_addr_q[0] == 1'(bank));
      assign bank_read  = fetch && (fetch_ptr_q[0] == 1'(bank));
      assign bank_addr  = bank_write ? ram_write_addr_q[AddrW-1:1] : fetch_ptr_q[AddrW-1:1];

      gt_ram_sp #(
          .WIDTH      (WIDTH),
          .DEPTH      (BankDepth),
          .MACRO_DEPTH(MACRO_DEPTH),
          .MACRO_WIDTH(MACRO_WIDTH)
      ) u_ram (
          .clk  (clk),
          .ce   (bank_write || bank_read),
          .we   (bank_write),
          .addr (bank_addr),
          .wdata(ram_write_data_q),
          .rdata(bank_rdata[bank])
      );
    end

    // output buffer, head in slot 0
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buffer_count_q <= '0;
      end else begin
        buffer_count_q <= buffer_count_q + 2'(fetch_valid_q) - 2'(pop);
      end
    end

    assign fill_slot = buffer_count_q - 2'(pop);

    always_ff @(posedge clk) begin
      for (int slot = 0; slot < BufferDepth; slot++) begin
        if (fetch_valid_q && (fill_slot == 2'(slot))) begin
          buffer_q[slot] <= bank_rdata[fetch_bank_q];
        end else if (pop && (slot < BufferDepth - 1)) begin
          buffer_q[slot] <= buffer_q[slot+1];
        end
      end
    end

    assign pop_data = buffer_q[0];
    assign empty = buffer_count_q == '0;

  end

endmodule
