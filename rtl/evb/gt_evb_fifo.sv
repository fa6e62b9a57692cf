module gt_evb_fifo
  import gt_pkg::*;
  import gt_evb_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   tcd_resync,
    input  logic                   cycle_odd,
    // builder
    output logic [BLOCK_PTR_W-1:0] fifo_build_base,
    output logic                   fifo_build_room,
    input  logic [BLOCK_LEN_W-1:0] build_fifo_len,
    input  logic                   build_fifo_reserve,
    input  logic                   build_fifo_publish,
    input  logic                   build_fifo_abort,
    input  logic                   build_fifo_write,
    input  logic [  ROW_PTR_W-1:0] build_fifo_write_row,
    input  logic [      ROW_W-1:0] build_fifo_write_data,
    // output handler
    output logic                   build_out_len_valid,
    output logic [BLOCK_LEN_W-1:0] build_out_len,
    input  logic                   out_build_len_pop,
    output logic                   build_out_beat_valid,
    output logic [     BEAT_W-1:0] build_out_beat,
    input  logic                   out_build_beat_ready,
    // beats held, counting the block being written
    output logic [  BLOCK_PTR_W:0] fifo_occupancy
);

  localparam int unsigned OutCountW = $clog2(OUT_BUFFER_BEATS + 1);

  // beat pointers with a wrap bit
  logic [BEAT_PTR_W-1:0] published_q;
  logic [BEAT_PTR_W-1:0] reserved_q;
  logic [BEAT_PTR_W-1:0] read_q;
  logic [BEAT_PTR_W-1:0] taken_q;
  logic [BEAT_PTR_W-1:0] block_end;
  logic [   ROW_PTR_W:0] row_span;
  logic [BEAT_PTR_W-1:0] available;
  logic                  len_full;
  logic                  len_empty;

  logic                  room_q;
  logic [   ROW_PTR_W:0] last_row;
  logic                  read_two;
  logic                  ram_read;
  logic [     ROW_W-1:0] ram_rdata;
  logic                  fetch_q;
  logic                  fetch_low_q;
  logic                  fetch_two_q;

  logic [    BEAT_W-1:0] out_q        [OUT_BUFFER_BEATS];
  logic [ OUT_PTR_W-1:0] out_write_q;
  logic [ OUT_PTR_W-1:0] out_read_q;
  logic [ OutCountW-1:0] out_count_q;
  logic [ OutCountW-1:0] out_inflight;
  logic                  out_pop;

  // Room is counted in rows from the oldest beat not yet taken, so beats in
  // the output buffer still count and the fill never exceeds the RAM.
  assign block_end = published_q + BEAT_PTR_W'(build_fifo_len);
  assign last_row  = block_end[BEAT_PTR_W-1:1] - (ROW_PTR_W + 1)'(!block_end[0]);
  assign row_span  = last_row - taken_q[BEAT_PTR_W-1:1];

  // The builder reads room one cycle after it sets the length, and room only
  // grows while it waits, so the registered value is safe.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_q <= 1'b0;
    end else begin
      room_q <= row_span < (ROW_PTR_W + 1)'(FIFO_ROWS) && !len_full;
    end
  end

  assign fifo_build_room = room_q;
  assign fifo_build_base = published_q[BLOCK_PTR_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      published_q <= '0;
      reserved_q  <= '0;
    end else if (tcd_resync) begin
      published_q <= '0;
      reserved_q  <= '0;
    end else if (build_fifo_abort) begin
      reserved_q <= published_q;
    end else if (build_fifo_reserve) begin
      reserved_q <= published_q + BEAT_PTR_W'(build_fifo_len);
    end else if (build_fifo_publish) begin
      published_q <= reserved_q;
    end
  end

  gt_evb_queue #(
      .WIDTH(BLOCK_LEN_W),
      .DEPTH(LEN_QUEUE_DEPTH)
  ) u_lengths (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (tcd_resync),
      .push     (build_fifo_publish && !tcd_resync),
      .push_data(BLOCK_LEN_W'(reserved_q - published_q)),
      .pop      (out_build_len_pop),
      .pop_data (build_out_len),
      .empty    (len_empty),
      .full     (len_full)
  );

  assign build_out_len_valid = !len_empty;

  // reads on odd cycles, a whole row when both of its beats are published
  assign available = published_q - read_q;
  assign out_inflight = fetch_q ? (fetch_two_q ? OutCountW'(2) : OutCountW'(1)) : '0;
  assign ram_read = cycle_odd && available != '0 && !tcd_resync &&
      out_count_q + out_inflight <= OutCountW'(OUT_BUFFER_BEATS - ROW_BEATS);
  assign read_two = !read_q[0] && available != BEAT_PTR_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q      <= '0;
      fetch_q     <= 1'b0;
      fetch_low_q <= 1'b0;
      fetch_two_q <= 1'b0;
    end else if (tcd_resync) begin
      read_q  <= '0;
      fetch_q <= 1'b0;
    end else begin
      fetch_q <= ram_read;
      if (ram_read) begin
        read_q      <= read_q + (read_two ? BEAT_PTR_W'(2) : BEAT_PTR_W'(1));
        fetch_low_q <= !read_q[0];
        fetch_two_q <= read_two;
      end
    end
  end

  gt_ram_sp #(
      .WIDTH      (ROW_W),
      .DEPTH      (FIFO_ROWS),
      .MACRO_DEPTH(FIFO_MACRO_DEPTH),
      .MACRO_WIDTH(FIFO_MACRO_WIDTH)
  ) u_ram (
      .clk  (clk),
      .ce   (build_fifo_write || ram_read),
      .we   (build_fifo_write),
      .addr (build_fifo_write ? build_fifo_write_row : read_q[ROW_PTR_W:1]),
      .wdata(build_fifo_write_data),
      .rdata(ram_rdata)
  );

  // beats toward the output handler
  assign out_pop = build_out_beat_valid && out_build_beat_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_write_q <= '0;
      out_read_q  <= '0;
      out_count_q <= '0;
      taken_q     <= '0;
    end else if (tcd_resync) begin
      out_write_q <= '0;
      out_read_q  <= '0;
      out_count_q <= '0;
      taken_q     <= '0;
    end else begin
      out_write_q <= out_write_q + OUT_PTR_W'(out_inflight);
      out_count_q <= out_count_q + out_inflight - OutCountW'(out_pop);
      if (out_pop) begin
        out_read_q <= out_read_q + 1'b1;
        taken_q    <= taken_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_q) begin
      out_q[out_write_q] <= fetch_low_q ? ram_rdata[BEAT_W-1:0] : ram_rdata[ROW_W-1:BEAT_W];
    end
    if (fetch_q && fetch_two_q) begin
      out_q[out_write_q+1'b1] <= ram_rdata[ROW_W-1:BEAT_W];
    end
  end

  assign build_out_beat_valid = out_count_q != '0;
  assign build_out_beat = out_q[out_read_q];

  // fill from the oldest beat not yet taken to the end of the reservation
  assign fifo_occupancy = reserved_q - taken_q;

endmodule
