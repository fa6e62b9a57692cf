module gt_evb_fifo_chk
  import gt_pkg::*;
  import gt_evb_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   tcd_resync,
    input logic                   cycle_odd,
    input logic [BLOCK_PTR_W-1:0] fifo_build_base,
    input logic                   fifo_build_room,
    input logic [BLOCK_LEN_W-1:0] build_fifo_len,
    input logic [      ROW_W-1:0] build_fifo_write_data,
    input logic [  BLOCK_PTR_W:0] fifo_occupancy,
    input logic                   build_fifo_reserve,
    input logic                   build_fifo_publish,
    input logic                   build_fifo_abort,
    input logic                   build_fifo_write,
    input logic [  ROW_PTR_W-1:0] build_fifo_write_row,
    input logic                   ram_read,
    input logic [ BEAT_PTR_W-1:0] published_q,
    input logic [ BEAT_PTR_W-1:0] reserved_q,
    input logic [ BEAT_PTR_W-1:0] read_q,
    input logic [ BEAT_PTR_W-1:0] taken_q,
    input logic [    ROW_PTR_W:0] row_span,
    input logic                   len_full,
    input logic                   out_build_len_pop,
    input logic                   build_out_len_valid,
    input logic                   build_out_beat_valid,
    input logic [     BEAT_W-1:0] build_out_beat,
    input logic                   out_build_beat_ready
);

  // the first edge can come at time zero, before the inputs are driven
  bit started_q;
  always_ff @(posedge clk) started_q <= 1'b1;

  logic                  open_q;
  logic [BEAT_PTR_W-1:0] unread;
  logic [BEAT_PTR_W-1:0] held;
  logic [ ROW_PTR_W-1:0] write_offset;
  // verilator lint_off UNUSEDSIGNAL
  // only the row of the last reserved beat is compared
  logic [BEAT_PTR_W-1:0] reserved_last;
  // verilator lint_on UNUSEDSIGNAL
  logic [   ROW_PTR_W:0] write_limit;

  // one reservation at a time, closed by a publish or an abort
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else if (tcd_resync || build_fifo_abort || build_fifo_publish) begin
      open_q <= 1'b0;
    end else if (build_fifo_reserve) begin
      open_q <= 1'b1;
    end
  end

  assign unread = published_q - read_q;
  assign held = reserved_q - taken_q;
  assign write_offset = build_fifo_write_row - published_q[ROW_PTR_W:1];
  assign reserved_last = reserved_q - 1'b1;
  assign write_limit = reserved_last[BEAT_PTR_W-1:1] - published_q[BEAT_PTR_W-1:1];

  control_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> !$isunknown(
      {
        build_fifo_reserve,
        build_fifo_publish,
        build_fifo_abort,
        build_fifo_write,
        ram_read,
        build_out_len_valid,
        build_out_beat_valid,
        out_build_len_pop,
        out_build_beat_ready
      }
  ));

  // RAM discipline
  write_even_a :
  assert property (@(posedge clk) disable iff (!rst_n) build_fifo_write |-> !cycle_odd)
  else $error("block FIFO written on an odd cycle");

  read_odd_a :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read |-> cycle_odd)
  else $error("block FIFO read on an even cycle");

  write_reserved_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      build_fifo_write |-> open_q && (ROW_PTR_W + 1)'(write_offset) <= write_limit)
  else $error("block FIFO write outside the block being built");

  // no overflow
  reserve_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      build_fifo_reserve |-> fifo_build_room && !open_q && row_span < (ROW_PTR_W + 1)'(FIFO_ROWS))
  else $error("block reserved without room or over another one");

  fill_limit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q |-> held <= BEAT_PTR_W'(BLOCK_FIFO_BEATS) && unread <= held)
  else $error("block FIFO holds more than its size");

  publish_reserved_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      build_fifo_publish |-> open_q && reserved_q != published_q)
  else $error("publish without a block");

  length_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) build_fifo_publish |-> !len_full)
  else $error("length queue overflow");

  length_pop_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_build_len_pop |-> build_out_len_valid)
  else $error("length popped from an empty queue");

  // beat stream
  beat_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      build_out_beat_valid && !out_build_beat_ready && !tcd_resync |=>
      build_out_beat_valid && $stable(
      build_out_beat
  ))
  else $error("beat withdrawn or changed before it was taken");

  // Beats as the builder and the output handler see them at the ports. A
  // beat leaves once, after its block is published, with the data written to
  // its place, and an abort leaves the next block at the same base.
  logic [BEAT_PTR_W-1:0] port_published_q;
  logic [BEAT_PTR_W-1:0] port_reserved_q;
  logic [BEAT_PTR_W-1:0] port_taken_q;
  logic [ROW_W-1:0] shadow_q[FIFO_ROWS];
  logic [ROW_W-1:0] shadow_row;
  logic [BEAT_W-1:0] shadow_beat;
  logic [ROW_PTR_W:0] port_span;
  logic out_pop;

  assign out_pop = build_out_beat_valid && out_build_beat_ready;
  assign shadow_row = shadow_q[port_taken_q[ROW_PTR_W:1]];
  assign shadow_beat = port_taken_q[0] ? shadow_row[ROW_W-1:BEAT_W] : shadow_row[BEAT_W-1:0];
  assign port_span = (ROW_PTR_W + 1)'((port_published_q + BEAT_PTR_W'(build_fifo_len) - 1'b1) >> 1)
      - (ROW_PTR_W + 1)'(port_taken_q >> 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_published_q <= '0;
      port_reserved_q  <= '0;
      port_taken_q     <= '0;
    end else if (tcd_resync) begin
      port_published_q <= '0;
      port_reserved_q  <= '0;
      port_taken_q     <= '0;
    end else begin
      if (build_fifo_abort) begin
        port_reserved_q <= port_published_q;
      end else if (build_fifo_reserve) begin
        port_reserved_q <= port_published_q + BEAT_PTR_W'(build_fifo_len);
      end else if (build_fifo_publish) begin
        port_published_q <= port_reserved_q;
      end
      port_taken_q <= port_taken_q + BEAT_PTR_W'(out_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (build_fifo_write) begin
      shadow_q[build_fifo_write_row] <= build_fifo_write_data;
    end
  end

  pop_published_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_pop |-> port_taken_q != port_published_q)
  else $error("beat taken before its block was published");

  beat_data_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_pop |-> build_out_beat == shadow_beat)
  else $error("beat %0d differs from the data written to its place", port_taken_q);

  base_published_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q |-> fifo_build_base == port_published_q[BLOCK_PTR_W-1:0])
  else $error("next block does not start after the published ones");

  occupancy_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q |-> fifo_occupancy == (open_q ? port_reserved_q : port_published_q) - port_taken_q)
  else $error("occupancy disagrees with the beats held");

  reserve_clear_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      build_fifo_reserve |-> port_span < (ROW_PTR_W + 1)'(FIFO_ROWS))
  else $error("block reserved over a row that holds a beat not yet taken");

endmodule

bind gt_evb_fifo gt_evb_fifo_chk u_gt_evb_fifo_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .tcd_resync           (tcd_resync),
    .cycle_odd            (cycle_odd),
    .fifo_build_base      (fifo_build_base),
    .fifo_build_room      (fifo_build_room),
    .build_fifo_len       (build_fifo_len),
    .build_fifo_write_data(build_fifo_write_data),
    .fifo_occupancy       (fifo_occupancy),
    .build_fifo_reserve   (build_fifo_reserve),
    .build_fifo_publish   (build_fifo_publish),
    .build_fifo_abort     (build_fifo_abort),
    .build_fifo_write     (build_fifo_write),
    .build_fifo_write_row (build_fifo_write_row),
    .ram_read             (ram_read),
    .published_q          (published_q),
    .reserved_q           (reserved_q),
    .read_q               (read_q),
    .taken_q              (taken_q),
    .row_span             (row_span),
    .len_full             (len_full),
    .out_build_len_pop    (out_build_len_pop),
    .build_out_len_valid  (build_out_len_valid),
    .build_out_beat_valid (build_out_beat_valid),
    .build_out_beat       (build_out_beat),
    .out_build_beat_ready (out_build_beat_ready)
);
