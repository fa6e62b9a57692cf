module gt_evb_queue_fv #(
    parameter  int unsigned WIDTH  = 4,
    parameter  int unsigned DEPTH  = 4,
    localparam int unsigned PtrW   = $clog2(DEPTH),
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             flush,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop,
    input logic             pick
);

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;
  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  logic [WIDTH-1:0] pop_data;
  logic empty;
  logic full;

  gt_evb_queue #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_queue (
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

  // one tracked entry with a value that no other push carries
  logic [WIDTH-1:0] value_q;
  logic tracking_q;
  logic taken_q;
  logic [CountW-1:0] ahead_q;
  logic [CountW-1:0] held_q;
  logic push_ok;
  logic pop_ok;
  logic track;

  always_ff @(posedge clk) value_q <= value_q;

  assign push_ok = push && !flush && held_q != CountW'(DEPTH);
  assign pop_ok  = pop && !flush && held_q != '0;
  assign track   = pick && push_ok && !tracking_q && !taken_q;

  always @(posedge clk) begin
    if (rst_n) begin
      assume (!push || (push_data == value_q) == track);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      held_q     <= '0;
      tracking_q <= 1'b0;
      taken_q    <= 1'b0;
      ahead_q    <= '0;
    end else begin
      held_q <= held_q + CountW'(push_ok) - CountW'(pop_ok);
      if (track) begin
        tracking_q <= 1'b1;
        ahead_q    <= held_q - CountW'(pop_ok);
      end else if (tracking_q && pop_ok) begin
        if (ahead_q == '0) begin
          tracking_q <= 1'b0;
          taken_q    <= 1'b1;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // the queue counts as the specification says
      assert (empty == (held_q == '0));
      assert (full == (held_q == CountW'(DEPTH)));
      // the tracked value leaves exactly once, after the entries ahead of it
      assert (!pop_ok || (pop_data == value_q) == (tracking_q && ahead_q == '0));
      cover (pop_ok && tracking_q && ahead_q == '0 && full);
      cover (flush && tracking_q);
    end
  end

  // lemmas for k-induction
  always @(posedge clk) begin
    if (rst_n) begin
      assert (u_queue.count_q == held_q);
      assert (held_q <= CountW'(DEPTH));
      assert (u_queue.write_ptr_q == PtrW'(u_queue.read_ptr_q + held_q));
      assert (!tracking_q || ahead_q < held_q);
      assert (!tracking_q || u_queue.entry_q[PtrW'(u_queue.read_ptr_q+ahead_q)] == value_q);
      for (int index = 0; index < DEPTH; index++) begin
        assert (!(PtrW'(PtrW'(index) - u_queue.read_ptr_q) < held_q
                  && !(tracking_q && PtrW'(PtrW'(index) - u_queue.read_ptr_q) == ahead_q))
                || u_queue.entry_q[index] != value_q);
      end
    end
  end

endmodule
