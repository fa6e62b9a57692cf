module gt_ldq_fv
  import gt_pkg::*;
#(
    parameter int unsigned BUFFER_BEATS = 8,
    parameter bit          LEMMAS       = 1'b1
) (
    input logic                     clk,
    input logic                     rst_n,
    // main stream
    input logic        [BEAT_W-1:0] main_tdata,
    input logic                     main_tlast,
    input logic                     main_tvalid,
    input logic                     main_tready,
    // settings
    input gt_ldq_cfg_t              cfg,
    input logic                     cfg_write,
    // local port
    input logic                     port_tready,
    // choice of the tracked beat
    input logic                     pick
);

  localparam int unsigned Pairs = BUFFER_BEATS / 2;
  localparam int unsigned PairW = $clog2(Pairs);
  localparam int unsigned CountW = PairW + 1;
  localparam int unsigned FillW = $clog2(BUFFER_BEATS) + 2;
  localparam int unsigned LengthW = FRAG_LEN_W + 2;
  localparam int unsigned RowW = 2 * BEAT_W;

  // reset in the first cycle, and in any later cycle
  logic started_q = 1'b0;
  logic rst_n_q = 1'b0;
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    rst_n_q   <= rst_n;
  end

  always @(posedge clk) begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  logic [LDQ_WORD_W-1:0] ldq_axis_tdata;
  logic                  ldq_axis_tlast;
  logic                  ldq_axis_tvalid;
  logic [LDQ_FILL_W-1:0] ldq_csr_fill;
  logic                  ldq_csr_copied;
  logic                  ldq_csr_dropped;

  gt_ldq #(
      .BUFFER_BEATS(BUFFER_BEATS)
  ) u_ldq (
      .clk              (clk),
      .rst_n            (rst_n),
      .axis_ldq_tdata   (main_tdata),
      .axis_ldq_tlast   (main_tlast),
      .axis_ldq_tvalid  (main_tvalid),
      .axis_ldq_tready  (main_tready),
      .csr_ldq_cfg      (cfg),
      .csr_ldq_cfg_write(cfg_write),
      .ldq_axis_tdata   (ldq_axis_tdata),
      .ldq_axis_tlast   (ldq_axis_tlast),
      .ldq_axis_tvalid  (ldq_axis_tvalid),
      .ldq_axis_tready  (port_tready),
      .ldq_csr_fill     (ldq_csr_fill),
      .ldq_csr_copied   (ldq_csr_copied),
      .ldq_csr_dropped  (ldq_csr_dropped)
  );

  // main stream, as the stream rules and the fragment format give it
  logic                             main_take;
  logic                             main_stall_q;
  logic            [    BEAT_W-1:0] main_data_q;
  logic                             main_last_q;
  logic                             main_inside_q;
  logic            [FRAG_LEN_W-1:0] main_length_q;
  logic            [  FRAG_LEN_W:0] main_beats_q;
  gt_frag_header_t                  main_header;

  assign main_take   = main_tvalid && main_tready;
  assign main_header = main_tdata;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      main_stall_q  <= 1'b0;
      main_inside_q <= 1'b0;
      main_length_q <= '0;
      main_beats_q  <= '0;
    end else begin
      main_stall_q <= main_tvalid && !main_tready;
      if (main_take) begin
        main_inside_q <= !main_tlast;
        main_beats_q  <= main_inside_q ? main_beats_q + 1'b1 : (FRAG_LEN_W + 1)'(1);
        if (!main_inside_q) begin
          main_length_q <= main_header.length;
        end
      end
    end
    main_data_q <= main_tdata;
    main_last_q <= main_tlast;
  end

  // A fragment is a header, at least one more beat and a trailer with tlast,
  // and never longer than its length field. A truncated one ends earlier.
  always @(posedge clk) begin
    if (rst_n) begin
      assume (!main_stall_q || (main_tvalid && main_tdata == main_data_q
                                && main_tlast == main_last_q));
      assume (!(main_take && !main_inside_q)
              || (!main_tlast && main_header.length >= FRAG_LEN_W'(2)));
      assume (!(main_take && main_inside_q) || main_beats_q < (FRAG_LEN_W + 1)'(main_length_q));
    end
  end

  // The prescale changes only with a settings write, or in reset. The enable
  // and select bits are read only at a header and are left free.
  logic [LDQ_PRESCALE_W-1:0] prescale_q;
  always_ff @(posedge clk) prescale_q <= cfg.prescale;

  always @(posedge clk) begin
    if (rst_n && rst_n_q && !cfg_write) begin
      assume (cfg.prescale == prescale_q);
    end
  end

  // beat seen one cycle after its transfer
  logic                  beat_valid_q;
  logic                  beat_header_q;
  logic                  beat_last_q;
  logic [           2:0] beat_type_q;
  logic                  beat_cal_q;
  logic [FRAG_LEN_W-1:0] beat_length_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= main_take;
    end
    if (main_take) begin
      beat_header_q <= !main_inside_q;
      beat_last_q   <= main_tlast;
      beat_type_q   <= main_header.event_type;
      beat_cal_q    <= main_header.status.calibration;
      beat_length_q <= main_header.length;
    end
  end

  // selection, with the physics normal headers counted modulo the prescale
  logic                      decide;
  logic                      physics;
  logic                      kind_on;
  logic                      selected;
  logic [LDQ_PRESCALE_W-1:0] period;
  logic [LDQ_PRESCALE_W-1:0] period_q;
  logic [LDQ_PRESCALE_W-1:0] normals;
  logic [LDQ_PRESCALE_W-1:0] normals_q;

  assign decide   = beat_valid_q && beat_header_q;
  assign physics  = beat_type_q == 3'(EVENT_NORMAL) && !beat_cal_q;
  assign period   = cfg.prescale == '0 ? LDQ_PRESCALE_W'(1) : cfg.prescale;
  assign period_q = prescale_q == '0 ? LDQ_PRESCALE_W'(1) : prescale_q;
  assign normals  = cfg_write ? '0 : normals_q;

  always_comb begin
    if (beat_cal_q) begin
      kind_on = cfg.select.calibration;
    end else if (beat_type_q == 3'(EVENT_NORMAL)) begin
      kind_on = cfg.select.normal && normals == '0;
    end else if (beat_type_q == 3'(EVENT_EMPTY)) begin
      kind_on = cfg.select.empty;
    end else if (beat_type_q == 3'(EVENT_REJECTED)) begin
      kind_on = cfg.select.rejected;
    end else if (beat_type_q == 3'(EVENT_LOST)) begin
      kind_on = cfg.select.lost;
    end else begin
      kind_on = cfg.select.flushed;
    end
  end

  assign selected = decide && cfg.enable && beat_type_q <= 3'(EVENT_FLUSHED) && kind_on;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      normals_q <= '0;
    end else if (decide && physics) begin
      normals_q <= (LDQ_PRESCALE_W + 1)'(normals) + 1'b1 == (LDQ_PRESCALE_W + 1)'(period)
          ? '0 : normals + 1'b1;
    end else if (cfg_write) begin
      normals_q <= '0;
    end
  end

  // admission against the fill in beats
  logic [LengthW-1:0] need;
  logic               fits;
  logic               admit;
  logic               drop;
  logic               keep;
  logic [  FillW-1:0] position;
  logic [  FillW-1:0] beats_next;
  logic               close;

  logic [  FillW-1:0] fill_q;
  logic               copy_q;
  logic [  FillW-1:0] copy_beats_q;
  logic [  FillW-1:0] copy_reserve_q;
  logic               free_valid_q;
  logic [  FillW-1:0] free_q;
  logic [  FillW-1:0] reserve;

  // pairs closed by the copies and released on the port, with a wrap bit
  logic [ CountW-1:0] closed_q;
  logic [ CountW-1:0] released_q;

  logic               port_take;
  logic [        2:0] port_word_q;
  logic               port_pair_end;

  assign need = LengthW'(beat_length_q) + LengthW'(beat_length_q[0]);
  assign fits = LengthW'(fill_q) + need <= LengthW'(BUFFER_BEATS);
  assign admit = selected && fits;
  assign drop = selected && !fits;
  assign keep = beat_valid_q && (beat_header_q ? admit : copy_q);
  assign position = beat_header_q ? '0 : copy_beats_q;
  assign beats_next = position + 1'b1;
  assign close = keep && (position[0] || beat_last_q);
  assign reserve = beat_header_q ? FillW'(need) : copy_reserve_q;

  assign port_take = ldq_axis_tvalid && port_tready;
  assign port_pair_end = port_take && (port_word_q == 3'd7 || ldq_axis_tlast);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_q         <= '0;
      copy_q         <= 1'b0;
      copy_beats_q   <= '0;
      copy_reserve_q <= '0;
      free_valid_q   <= 1'b0;
      free_q         <= '0;
      closed_q       <= '0;
      released_q     <= '0;
      port_word_q    <= '0;
    end else begin
      fill_q <= fill_q + (admit ? FillW'(need) : '0) - (free_valid_q ? free_q : '0)
          - (port_pair_end ? FillW'(2) : '0);
      free_valid_q <= keep && beat_last_q;
      if (keep) begin
        copy_q         <= !beat_last_q;
        copy_beats_q   <= beats_next;
        copy_reserve_q <= reserve;
        if (beat_last_q) begin
          free_q <= reserve - (beats_next + FillW'(beats_next[0]));
        end
      end
      closed_q   <= closed_q + CountW'(close);
      released_q <= released_q + CountW'(port_pair_end);
      if (port_take) begin
        port_word_q <= ldq_axis_tlast ? '0 : port_word_q + 1'b1;
      end
    end
  end

  // buffer accesses
  logic [CountW-1:0] writes_q;
  logic [CountW-1:0] reads_q;
  logic              ram_write;
  logic              ram_read;

  assign ram_write = u_ldq.ram_writer_grant;
  assign ram_read  = u_ldq.reader_ram_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_q <= '0;
      reads_q  <= '0;
    end else begin
      writes_q <= writes_q + CountW'(ram_write);
      reads_q  <= reads_q + CountW'(ram_read);
    end
  end

  // one tracked beat of the main stream
  typedef enum logic [1:0] {
    TRACK_IDLE = 2'd0,
    TRACK_TAP  = 2'd1,
    TRACK_KEPT = 2'd2
  } track_e;

  track_e                  track_q;
  logic   [    BEAT_W-1:0] track_data_q;
  logic                    track_last_q;
  logic   [    CountW-1:0] track_pair_q;
  logic                    track_high_q;
  logic   [    CountW-1:0] track_offset;
  logic                    port_at_track;
  logic   [LDQ_WORD_W-1:0] track_word;

  assign track_offset = track_pair_q - released_q;
  assign port_at_track = track_q == TRACK_KEPT && track_offset == '0
      && port_word_q[2] == track_high_q;
  assign track_word = track_data_q[LDQ_WORD_W*port_word_q[1:0]+:LDQ_WORD_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_q <= TRACK_IDLE;
    end else begin
      case (track_q)
        TRACK_IDLE: begin
          if (main_take && pick) begin
            track_q      <= TRACK_TAP;
            track_data_q <= main_tdata;
            track_last_q <= main_tlast;
          end
        end
        TRACK_TAP: begin
          track_q      <= keep ? TRACK_KEPT : TRACK_IDLE;
          track_pair_q <= closed_q;
          track_high_q <= position[0];
        end
        default: begin
          if (port_take && port_at_track && port_word_q[1:0] == 2'd3) begin
            track_q <= TRACK_IDLE;
          end
        end
      endcase
    end
  end

  // decisions of the cycle before, for the counter events
  logic selected_q;
  logic admit_q;
  logic drop_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      selected_q <= 1'b0;
      admit_q    <= 1'b0;
      drop_q     <= 1'b0;
    end else begin
      selected_q <= selected;
      admit_q    <= admit;
      drop_q     <= drop;
    end
  end

  // local port handshake
  logic                  hold_q;
  logic [LDQ_WORD_W-1:0] hold_data_q;
  logic                  hold_last_q;
  logic                  port_last_taken_q;

  always_ff @(posedge clk) begin
    hold_q            <= rst_n && ldq_axis_tvalid && !port_tready;
    hold_data_q       <= ldq_axis_tdata;
    hold_last_q       <= ldq_axis_tlast;
    port_last_taken_q <= rst_n && port_take && ldq_axis_tlast;
  end

  // properties
  always @(posedge clk) begin
    if (!rst_n || !rst_n_q) begin
      assert (!ldq_axis_tvalid);
    end
    if (rst_n) begin
      // fill and buffer
      assert (ldq_csr_fill == LDQ_FILL_W'(fill_q));
      assert (fill_q <= FillW'(BUFFER_BEATS));
      assert (!ram_write || (u_ldq.writer_ram_pair == writes_q[PairW-1:0]
                             && CountW'(writes_q - released_q) < CountW'(Pairs)));
      assert (!ram_read || (reads_q != writes_q && u_ldq.reader_ram_pair == reads_q[PairW-1:0]));
      assert (!(ram_write && ram_read));

      // a copy holds exactly the beats of an admitted fragment
      assert (u_ldq.admit_writer_keep == keep);

      // every word on the port belongs to a copied pair, in its place
      assert (!port_take || closed_q != released_q);
      assert (!(port_take && port_at_track) || (ldq_axis_tdata == track_word
              && ldq_axis_tlast == (port_word_q[1:0] == 2'd3 && track_last_q)));
      assert (!(port_pair_end && track_q == TRACK_KEPT && track_offset == '0)
              || port_word_q == {track_high_q, 2'd3});

      // stable under backpressure
      assert (!hold_q || (ldq_axis_tvalid && ldq_axis_tdata == hold_data_q
                          && ldq_axis_tlast == hold_last_q));

      // counter events
      assert (ldq_csr_copied == admit_q);
      assert (ldq_csr_dropped == drop_q);
      assert ((ldq_csr_copied || ldq_csr_dropped) == selected_q);
      assert (!(ldq_csr_copied && ldq_csr_dropped));
    end
  end

  // cover points
  always @(posedge clk) begin
    cover (!rst_n && rst_n_q && hold_q && copy_q);
    if (rst_n) begin
      cover (drop && need <= LengthW'(BUFFER_BEATS));
      cover (cfg_write && decide && physics && normals_q != '0 && admit);
      cover (admit && fill_q != '0 && LengthW'(fill_q) + need == LengthW'(BUFFER_BEATS));
      cover (free_valid_q && free_q != '0);
      cover (u_ldq.u_writer.count_q == 2'd2);
      cover (port_last_taken_q && port_take);
      cover (port_take && port_at_track && port_word_q == 3'd3 && !track_high_q);
      cover (port_take && port_at_track && port_word_q == 3'd7 && track_last_q);
    end
  end

  // lemmas for k-induction
  logic            [CountW-1:0] in_flight;
  logic            [CountW-1:0] written_ahead;
  logic            [CountW-1:0] read_ahead;
  logic            [CountW-1:0] current_offset;
  logic            [CountW-1:0] entry_offset;
  logic                         entry_select;
  logic            [   FillW:0] copy_left;
  logic            [  RowW-1:0] ram_row;
  logic            [  RowW-1:0] entry_row;
  logic            [       1:0] ram_end;
  logic            [       1:0] entry_end;
  logic                         next_pending;
  gt_frag_header_t              tap_header;

  assign in_flight = closed_q - released_q;
  assign written_ahead = u_ldq.u_writer.written_q - released_q;
  assign read_ahead = u_ldq.u_reader.read_q - released_q;
  assign next_pending = u_ldq.u_reader.next_valid_q || u_ldq.u_reader.fetch_q;
  assign current_offset = read_ahead - 1'b1 - CountW'(next_pending);
  assign entry_offset = track_offset - written_ahead;
  assign entry_select = u_ldq.u_writer.pop_sel_q ^ entry_offset[0];
  assign copy_left = (FillW + 1)'(copy_reserve_q) - (FillW + 1)'({copy_beats_q[FillW-1:1], 1'b0});
  assign ram_row = u_ldq.u_ram.g_flops.mem[track_pair_q[PairW-1:0]];
  assign ram_end = u_ldq.end_q[track_pair_q[PairW-1:0]];
  assign entry_row = u_ldq.u_writer.entry_q[entry_select];
  assign entry_end = u_ldq.u_writer.entry_end_q[entry_select];
  assign tap_header = u_ldq.tap_data_q;

  // the tracked beat and its end bit in a pair, and the pair not cut before it
  function automatic logic track_in(logic [RowW-1:0] row, logic [1:0] ends);
    return row[BEAT_W*track_high_q+:BEAT_W] == track_data_q && ends[track_high_q] == track_last_q
        && !(track_high_q && ends[0]);
  endfunction

  always @(posedge clk) begin
    if (rst_n && LEMMAS) begin
      // tap stage
      assert (u_ldq.tap_valid_q == beat_valid_q);
      assert (u_ldq.expect_header_q == !main_inside_q);
      assert (!beat_valid_q || (u_ldq.tap_header_q == beat_header_q
                                && u_ldq.tap_last_q == beat_last_q));
      assert (!decide || (tap_header.event_type == beat_type_q
                          && tap_header.status.calibration == beat_cal_q
                          && tap_header.length == beat_length_q));

      // main stream
      assert (!main_inside_q || (main_beats_q != '0
                                 && main_beats_q <= (FRAG_LEN_W + 1)'(main_length_q)));

      // prescale count
      assert (normals_q < period_q);
      assert (u_ldq.u_admit.prescale_left_q == (normals_q == '0 ? '0 : period_q - normals_q));

      // copy in progress
      assert (u_ldq.u_admit.copying_q == copy_q);
      assert (u_ldq.u_admit.odd_q == (copy_q && copy_beats_q[0]));
      assert (!copy_q || (copy_beats_q != '0 && !decide
                          && main_beats_q == (FRAG_LEN_W + 1)'(copy_beats_q)
                                             + (FRAG_LEN_W + 1)'(beat_valid_q)
                          && (FRAG_LEN_W + 1)'(copy_reserve_q)
                             == (FRAG_LEN_W + 1)'(main_length_q) + (FRAG_LEN_W + 1)'(main_length_q[0])
                          && (main_inside_q || (beat_valid_q && beat_last_q))));
      assert (!copy_q || ((FillW + 1)'({u_ldq.u_admit.left_q, 1'b0})
                          == copy_left - (FillW + 1)'({copy_beats_q[0], 1'b0})));
      assert (u_ldq.u_admit.free_valid_q == free_valid_q);
      assert (!free_valid_q || (FillW'({u_ldq.u_admit.left_q, 1'b0}) == free_q && !copy_q));

      // fill as pairs held and reserved
      assert (u_ldq.u_admit.room_q == CountW'(Pairs) - u_ldq.u_admit.fill_q);
      assert (in_flight <= CountW'(Pairs));
      assert ((FillW + 1)'(fill_q) == (FillW + 1)'({in_flight, 1'b0})
              + (copy_q ? copy_left : '0) + (free_valid_q ? (FillW + 1)'(free_q) : '0));

      // waiting pairs and the buffer pointers
      assert (u_ldq.u_writer.count_q <= 2'd2);
      assert (u_ldq.u_writer.written_q + CountW'(u_ldq.u_writer.count_q) == closed_q);
      assert ((u_ldq.u_writer.push_sel_q ^ u_ldq.u_writer.pop_sel_q) == u_ldq.u_writer.count_q[0]);
      assert (writes_q == u_ldq.u_writer.written_q);
      assert (reads_q == u_ldq.u_reader.read_q);
      assert (written_ahead <= in_flight);
      assert (read_ahead <= written_ahead);
      assert (read_ahead == CountW'(next_pending)
              + CountW'(u_ldq.u_reader.current_valid_q)
              + CountW'(u_ldq.u_reader.out_valid_q && u_ldq.u_reader.out_pair_last_q));

      // a fetched pair is at the RAM output in the cycle after its read only
      assert (u_ldq.u_ram.g_flops.read_q == u_ldq.u_reader.fetch_q);
      assert (!u_ldq.u_reader.fetch_q || (!u_ldq.u_reader.next_valid_q && !u_ldq.read_slot_q));

      // serializer against the word on the port
      assert (!u_ldq.u_reader.out_last_q || u_ldq.u_reader.out_pair_last_q);
      assert (u_ldq.u_reader.out_valid_q || port_word_q == '0);
      assert (!(u_ldq.u_reader.out_valid_q && u_ldq.u_reader.out_pair_last_q)
              || port_word_q == 3'd7 || (port_word_q == 3'd3 && u_ldq.u_reader.out_last_q));
      assert (!(u_ldq.u_reader.out_valid_q && !u_ldq.u_reader.out_pair_last_q)
              || (u_ldq.u_reader.current_valid_q && current_offset == '0
                  && u_ldq.u_reader.word_q == port_word_q + 1'b1 && port_word_q != 3'd7
                  && !(port_word_q == 3'd3 && u_ldq.u_reader.current_end_q[0])));
      assert (!(u_ldq.u_reader.out_valid_q && u_ldq.u_reader.out_pair_last_q
                && u_ldq.u_reader.current_valid_q)
              || (current_offset == CountW'(1) && u_ldq.u_reader.word_q == '0));
      assert (!(!u_ldq.u_reader.out_valid_q && u_ldq.u_reader.current_valid_q)
              || (current_offset == '0 && u_ldq.u_reader.word_q == '0));
      assert (!(u_ldq.u_reader.current_valid_q && u_ldq.u_reader.current_end_q[0])
              || u_ldq.u_reader.word_q <= 3'd3);

      // the tracked beat, wherever it is
      assert (track_q != TRACK_TAP || (beat_valid_q && u_ldq.tap_data_q == track_data_q
                                       && beat_last_q == track_last_q));
      if (track_q == TRACK_KEPT) begin
        assert (track_offset <= in_flight);
        assert (track_offset != '0 || !port_word_q[2] || track_high_q);
        assert (track_offset != in_flight || (!track_high_q && !track_last_q && copy_q
                                              && copy_beats_q[0]
                                              && u_ldq.u_writer.half_q == track_data_q));
        assert (!(track_offset >= written_ahead && track_offset < in_flight)
                || (entry_offset < CountW'(u_ldq.u_writer.count_q) && track_in(
            entry_row, entry_end
        )));
        assert (!(track_offset < written_ahead) || track_in(ram_row, ram_end));
        assert (!(u_ldq.u_reader.fetch_q && track_offset == read_ahead - 1'b1) || track_in(
            u_ldq.ram_reader_data, u_ldq.u_reader.next_end_q
        ));
        assert (!(u_ldq.u_reader.next_valid_q && track_offset == read_ahead - 1'b1) || track_in(
            u_ldq.u_reader.next_q, u_ldq.u_reader.next_end_q
        ));
        assert (!(u_ldq.u_reader.current_valid_q && track_offset == current_offset) || track_in(
            u_ldq.u_reader.current_q, u_ldq.u_reader.current_end_q
        ));
        assert (!(u_ldq.u_reader.out_valid_q && track_offset == '0 && track_high_q
                  && !port_word_q[2]) || !u_ldq.u_reader.out_pair_last_q);
        assert (!(u_ldq.u_reader.out_valid_q && port_at_track)
                || (u_ldq.u_reader.out_data_q == track_word
                    && u_ldq.u_reader.out_last_q == (port_word_q[1:0] == 2'd3 && track_last_q)
                    && u_ldq.u_reader.out_pair_last_q
                       == (port_word_q == 3'd7 || (port_word_q == 3'd3 && track_last_q))));
      end
    end
  end

endmodule
