module gt_evb_fifo_fv
  import gt_pkg::*;
  import gt_evb_pkg::*;
(
    input logic                   clk,
    input logic                   resync,
    // builder
    input logic [BLOCK_LEN_W-1:0] len,
    input logic                   reserve,
    input logic                   publish,
    input logic                   abort,
    input logic                   write,
    input logic [  ROW_PTR_W-1:0] write_row,
    input logic [      ROW_W-1:0] write_data,
    // output handler
    input logic                   len_pop,
    input logic                   beat_ready,
    // choice of the tracked beat
    input logic                   pick,
    input logic [BLOCK_LEN_W-1:0] pick_offset
);

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;
  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  // even cycles write, odd cycles read, as the core toggles it
  logic cycle_odd_q;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_odd_q <= 1'b0;
    end else begin
      cycle_odd_q <= !cycle_odd_q;
    end
  end

  logic [BLOCK_PTR_W-1:0] base;
  logic                   room;
  logic                   len_valid;
  logic [BLOCK_LEN_W-1:0] out_len;
  logic                   beat_valid;
  logic [     BEAT_W-1:0] beat;
  logic [  BLOCK_PTR_W:0] occupancy;

  gt_evb_fifo u_fifo (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tcd_resync           (resync),
      .cycle_odd            (cycle_odd_q),
      .fifo_build_base      (base),
      .fifo_build_room      (room),
      .build_fifo_len       (len),
      .build_fifo_reserve   (reserve),
      .build_fifo_publish   (publish),
      .build_fifo_abort     (abort),
      .build_fifo_write     (write),
      .build_fifo_write_row (write_row),
      .build_fifo_write_data(write_data),
      .build_out_len_valid  (len_valid),
      .build_out_len        (out_len),
      .out_build_len_pop    (len_pop),
      .build_out_beat_valid (beat_valid),
      .build_out_beat       (beat),
      .out_build_beat_ready (beat_ready),
      .fifo_occupancy       (occupancy)
  );

  // beats published, reserved and taken, as the specification counts them
  logic [BEAT_PTR_W-1:0] published_q;
  logic [BEAT_PTR_W-1:0] reserved_q;
  logic [BEAT_PTR_W-1:0] taken_q;
  logic open_q;
  logic [BLOCK_LEN_W-1:0] len_q;
  logic [BEAT_PTR_W-1:0] reserve_end;
  logic [ROW_PTR_W-1:0] reserve_first_row;
  logic [ROW_PTR_W-1:0] reserve_last_row;
  logic out_pop;

  assign reserve_end = published_q + BEAT_PTR_W'(len);
  assign reserve_first_row = published_q[ROW_PTR_W:1];
  assign reserve_last_row = ROW_PTR_W'((reserved_q - 1'b1) >> 1);
  assign out_pop = beat_valid && beat_ready;

  // rows from the oldest beat not taken to the last row of a new block
  logic [ROW_PTR_W:0] reserve_span;
  assign reserve_span = (ROW_PTR_W + 1)'((reserve_end - 1'b1) >> 1) - (ROW_PTR_W + 1)'(taken_q >> 1);

  logic publish_q;
  always_ff @(posedge clk) begin
    len_q     <= len;
    publish_q <= publish;
  end

  // contract of the builder
  always @(posedge clk) begin
    if (rst_n) begin
      assume (len != '0);
      assume (32'(reserve) + 32'(publish) + 32'(abort) <= 1);
      // a reservation asks for room one cycle after its length is set
      assume (!reserve || (room && !open_q && len == len_q && !publish_q));
      assume (!publish || open_q);
      // writes on even cycles, inside the block being written
      assume (!write || (!cycle_odd_q && open_q
                         && ROW_PTR_W'(write_row - reserve_first_row)
                            <= ROW_PTR_W'(reserve_last_row - reserve_first_row)));
      // the output handler pops a length only when one is there
      assume (!len_pop || len_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || resync) begin
      published_q <= '0;
      reserved_q  <= '0;
      taken_q     <= '0;
      open_q      <= 1'b0;
    end else begin
      if (abort) begin
        reserved_q <= published_q;
        open_q     <= 1'b0;
      end else if (reserve) begin
        reserved_q <= reserve_end;
        open_q     <= 1'b1;
      end else if (publish) begin
        published_q <= reserved_q;
        open_q      <= 1'b0;
      end
      if (out_pop) begin
        taken_q <= taken_q + 1'b1;
      end
    end
  end

  // one tracked beat of a reserved block, followed to the output
  typedef enum logic [1:0] {
    TRACK_NONE      = 2'd0,
    TRACK_RESERVED  = 2'd1,
    TRACK_PUBLISHED = 2'd2
  } track_e;

  track_e track_q;
  logic [BEAT_PTR_W-1:0] position_q;
  logic [BEAT_W-1:0] data_q;
  logic written_q;
  logic [ROW_PTR_W-1:0] track_row;
  logic write_track;
  logic [BEAT_W-1:0] write_half;

  assign track_row   = position_q[ROW_PTR_W:1];
  assign write_track = write && write_row == track_row && track_q != TRACK_NONE;
  assign write_half  = position_q[0] ? write_data[ROW_W-1:BEAT_W] : write_data[BEAT_W-1:0];

  // The builder rewrites the last beat of the block before unchanged when its
  // own block starts in the same row.
  always @(posedge clk) begin
    if (rst_n) begin
      assume (!(write_track && track_q == TRACK_PUBLISHED && position_q + 1'b1 == published_q
                && published_q[0]) || write_half == data_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || resync) begin
      track_q   <= TRACK_NONE;
      written_q <= 1'b0;
    end else begin
      case (track_q)
        TRACK_NONE: begin
          if (reserve && pick && pick_offset < len) begin
            track_q    <= TRACK_RESERVED;
            position_q <= published_q + BEAT_PTR_W'(pick_offset);
            written_q  <= 1'b0;
          end
        end
        TRACK_RESERVED: begin
          if (abort || (publish && !(written_q || write_track))) begin
            track_q <= TRACK_NONE;
          end else if (publish) begin
            track_q <= TRACK_PUBLISHED;
          end
        end
        default: begin
          if (out_pop && taken_q == position_q) begin
            track_q <= TRACK_NONE;
          end
        end
      endcase
      if (write_track) begin
        data_q    <= write_half;
        written_q <= 1'b1;
      end
    end
  end

  // The RAM is cut from the proof. Its read data are free except in the cycle
  // after a read of the tracked row, which returns the last data written to it.
  logic ram_read_q;
  logic [ROW_PTR_W-1:0] ram_read_row_q;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ram_read_q <= 1'b0;
    end else begin
      ram_read_q <= u_fifo.ram_read && !write;
    end
    if (u_fifo.ram_read && !write) begin
      ram_read_row_q <= u_fifo.read_q[ROW_PTR_W:1];
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assume (!(ram_read_q && ram_read_row_q == track_row && track_q != TRACK_NONE && written_q)
              || (position_q[0] ? u_fifo.ram_rdata[ROW_W-1:BEAT_W]
                                : u_fifo.ram_rdata[BEAT_W-1:0]) == data_q);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // a beat leaves only after its block is published, and exactly once
      assert (!out_pop || taken_q != published_q);
      assert (!(out_pop && track_q == TRACK_PUBLISHED && taken_q == position_q) || beat == data_q);
      // blocks start right after the published ones, so an abort frees its rows
      assert (base == published_q[BLOCK_PTR_W-1:0]);
      assert (occupancy == (open_q ? reserved_q : published_q) - taken_q);
      // a new block never covers a row that still holds a beat not taken
      assert (!reserve || reserve_span < (ROW_PTR_W + 1)'(FIFO_ROWS));
      cover (out_pop && track_q == TRACK_PUBLISHED && taken_q == position_q && published_q[0]);
      cover (abort && open_q && published_q != taken_q);
    end
  end

  // lemmas for k-induction
  localparam int unsigned OutCountW = $clog2(OUT_BUFFER_BEATS + 1);

  logic [BEAT_PTR_W-1:0] held;
  logic [BEAT_PTR_W-1:0] fetched;
  logic [BEAT_PTR_W-1:0] track_ahead;
  logic [ OutCountW-1:0] out_count;
  logic [ OUT_PTR_W-1:0] track_slot;

  assign held = published_q - taken_q;
  assign fetched = u_fifo.read_q - taken_q;
  assign track_ahead = position_q - taken_q;
  assign out_count = u_fifo.out_count_q;
  assign track_slot = u_fifo.out_read_q + OUT_PTR_W'(track_ahead);

  always @(posedge clk) begin
    if (rst_n) begin
      assert (u_fifo.published_q == published_q);
      assert (u_fifo.reserved_q == (open_q ? reserved_q : published_q));
      assert (u_fifo.taken_q == taken_q);
      assert (held <= BEAT_PTR_W'(BLOCK_FIFO_BEATS));
      assert (!open_q || ((ROW_PTR_W + 1)'((reserved_q - 1'b1) >> 1) - (ROW_PTR_W + 1)'(taken_q >> 1))
                         < (ROW_PTR_W + 1)'(FIFO_ROWS));
      assert (!open_q || (reserved_q != published_q && reserved_q - taken_q > held));
      assert (fetched <= held);
      assert (fetched == BEAT_PTR_W'(out_count + u_fifo.out_inflight));
      assert (32'(out_count) + 32'(u_fifo.out_inflight) <= OUT_BUFFER_BEATS);
      assert (u_fifo.out_write_q == OUT_PTR_W'(u_fifo.out_read_q + out_count));
      assert (!u_fifo.fetch_q || (ram_read_q
                                  && ram_read_row_q == ROW_PTR_W'((taken_q + out_count) >> 1)
                                  && u_fifo.fetch_low_q == !(taken_q[0] ^ out_count[0])
                                  && (!u_fifo.fetch_two_q || u_fifo.fetch_low_q)));
      assert (track_q != TRACK_PUBLISHED || (written_q && track_ahead < held));
      assert (track_q != TRACK_RESERVED
              || (open_q && position_q - published_q < reserved_q - published_q));
      assert (!(track_q == TRACK_PUBLISHED && track_ahead < BEAT_PTR_W'(out_count))
              || u_fifo.out_q[track_slot] == data_q);
    end
  end

endmodule
