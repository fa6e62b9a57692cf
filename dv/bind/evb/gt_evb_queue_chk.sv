module gt_evb_queue_chk #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned PtrW   = $clog2(DEPTH),
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             flush,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop,
    input logic [WIDTH-1:0] pop_data,
    input logic             empty,
    input logic             full
);

  // the first edge can come at time zero, before the inputs are driven
  bit started_q;
  always_ff @(posedge clk) started_q <= 1'b1;

  // entries as pushed, each leaves once and in push order
  logic [WIDTH-1:0] shadow_q[DEPTH];
  logic [PtrW-1:0] head_q;
  logic [PtrW-1:0] tail_q;
  logic [CountW-1:0] count_q;
  logic push_ok;
  logic pop_ok;

  assign push_ok = push && !flush && count_q != CountW'(DEPTH);
  assign pop_ok  = pop && !flush && count_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else if (flush) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= head_q + PtrW'(pop_ok);
      tail_q  <= tail_q + PtrW'(push_ok);
      count_q <= count_q + CountW'(push_ok) - CountW'(pop_ok);
    end
  end

  always_ff @(posedge clk) begin
    if (push_ok) begin
      shadow_q[tail_q] <= push_data;
    end
  end

  flags_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q |-> empty == (count_q == '0) && full == (count_q == CountW'(DEPTH)))
  else $error("queue flags disagree with the entries held");

  pop_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) pop_ok |-> pop_data == shadow_q[head_q])
  else $error("queue entry popped out of order");

endmodule

bind gt_evb_queue gt_evb_queue_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_gt_evb_queue_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (flush),
    .push     (push),
    .push_data(push_data),
    .pop      (pop),
    .pop_data (pop_data),
    .empty    (empty),
    .full     (full)
);
