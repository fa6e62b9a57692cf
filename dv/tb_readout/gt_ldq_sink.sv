module gt_ldq_sink (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [31:0] cycle,
    input  logic        flush,
    input  logic [ 1:0] mode,
    input  logic [ 6:0] stall_percent,
    input  logic [31:0] seed,
    input  logic        seed_load,
    input  logic [31:0] tdata,
    input  logic        tlast,
    input  logic        tvalid,
    output logic        tready,
    output logic [31:0] valid_cycles
);

  localparam logic [1:0] MODE_READY = 2'd0;
  localparam logic [1:0] MODE_RANDOM = 2'd1;
  localparam logic [1:0] MODE_HOLD = 2'd2;
  localparam logic [1:0] MODE_TOGGLE = 2'd3;

  logic [31:0] state = 32'h1;
  logic [31:0] first_valid = '0;
  logic waiting = 1'b0;
  int words_file;

  initial valid_cycles = '0;
  initial words_file = $fopen("ldq_words.txt", "w");

  function automatic logic [31:0] xorshift(input logic [31:0] value);
    logic [31:0] next;
    next = value ^ (value << 13);
    next = next ^ (next >> 17);
    return next ^ (next << 5);
  endfunction

  // ready pattern, stepped every cycle
  always @(posedge clk) begin
    if (seed_load) state <= (seed == 0) ? 32'h1 : seed;
    else state <= xorshift(state);
  end

  always_comb begin
    case (mode)
      MODE_READY: tready = 1'b1;
      MODE_RANDOM: tready = (state % 100) >= stall_percent;
      MODE_TOGGLE: tready = cycle[0];
      default: tready = 1'b0;
    endcase
  end

  // word log: taken cycle, first valid cycle, last, data
  always @(posedge clk) begin
    if (tvalid === 1'b1) valid_cycles <= valid_cycles + 1;
    if (!rst_n) begin
      waiting <= 1'b0;
    end else if (tvalid === 1'b1) begin
      if (!waiting) first_valid <= cycle;
      waiting <= !tready;
      if (tready) begin
        $fdisplay(words_file, "W %0d %0d %0d %h", cycle, waiting ? first_valid : cycle, tlast, tdata);
      end
    end
  end

  always @(negedge rst_n) $fdisplay(words_file, "R %0d", cycle);

  always @(flush) $fflush(words_file);

  final $fclose(words_file);

  // stream rules
  a_valid_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(tvalid));
  a_word_known :
  assert property (@(posedge clk) rst_n && tvalid |-> !$isunknown({tdata, tlast}));
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tlast
  ));
  // from the second edge in reset, because a flop started at a random value clears at the first
  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n && $past(!rst_n) |-> !tvalid);
  // the cycle in which rst_n rises and the next, before the synchronized release
  a_idle_at_release :
  assert property (@(posedge clk) rst_n && ($past(!rst_n) || $past(!rst_n, 2)) |-> !tvalid);

endmodule
