module gt_evb_queue #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned PtrW   = $clog2(DEPTH),
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             flush,
    input  logic             push,
    input  logic [WIDTH-1:0] push_data,
    input  logic             pop,
    output logic [WIDTH-1:0] pop_data,
    output logic             empty,
    output logic             full
);

  logic [ WIDTH-1:0] entry_q     [DEPTH];
  logic [  PtrW-1:0] write_ptr_q;
  logic [  PtrW-1:0] read_ptr_q;
  logic [CountW-1:0] count_q;
  logic              push_ok;
  logic              pop_ok;

  if (DEPTH != 2 ** PtrW) begin : g_depth_check
    $error("gt_evb_queue: DEPTH must be a power of two");
  end

  assign push_ok = push && !full;
  assign pop_ok  = pop && !empty;

  // pointers, a flush empties the queue at once
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else if (flush) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push_ok) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop_ok) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (push_ok != pop_ok) begin
        count_q <= push_ok ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_ok) begin
      entry_q[write_ptr_q] <= push_data;
    end
  end

  assign pop_data = entry_q[read_ptr_q];
  assign empty = count_q == '0;
  assign full = count_q == CountW'(DEPTH);

endmodule
