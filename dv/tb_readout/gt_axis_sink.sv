module gt_axis_sink #(
    parameter int unsigned DATA_W = 128
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [        31:0] cycle,
    input  logic                flush,
    input  logic [         1:0] mode,
    input  logic [         6:0] stall_percent,
    input  logic [        31:0] seed,
    input  logic                seed_load,
    input  logic [  DATA_W-1:0] tdata,
    input  logic [DATA_W/8-1:0] tkeep,
    input  logic                tlast,
    input  logic                tvalid,
    output logic                tready
);

  localparam logic [1:0] MODE_READY = 2'd0;
  localparam logic [1:0] MODE_RANDOM = 2'd1;
  localparam logic [1:0] MODE_HOLD = 2'd2;

  logic [31:0] state = 32'h1;
  logic [31:0] first_valid = '0;
  logic waiting = 1'b0;
  int beats_file;

  initial beats_file = $fopen("beats.txt", "w");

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
      default: tready = 1'b0;
    endcase
  end

  // beat log: taken cycle, first valid cycle, last, data
  always @(posedge clk) begin
    if (!rst_n) begin
      waiting <= 1'b0;
    end else if (tvalid === 1'b1) begin
      if (!waiting) first_valid <= cycle;
      waiting <= !tready;
      if (tready) begin
        $fdisplay(beats_file, "B %0d %0d %0d %h", cycle, waiting ? first_valid : cycle, tlast,
                  tdata);
      end
    end
  end

  always @(negedge rst_n) $fdisplay(beats_file, "R %0d", cycle);

  always @(flush) $fflush(beats_file);

  final $fclose(beats_file);

  // stream rules
  a_valid_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(tvalid));
  a_keep_full :
  assert property (@(posedge clk) rst_n && tvalid |-> tkeep == '1);
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tlast
  ) && $stable(
      tkeep
  ));
  // from the second edge in reset, because a flop started at a random value clears at the first
  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n && $past(!rst_n) |-> !tvalid);

endmodule
