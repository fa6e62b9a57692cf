module gt_evb_build
  import gt_pkg::*;
  import gt_evb_pkg::*;
#(
    parameter int unsigned BUILDER = 0
) (
    input logic clk,
    input logic rst_n,
    input logic tcd_resync,
    input logic cycle_odd,
    // slot table, this builder's links and column
    input logic [NUM_SLOTS-1:0][LINKS_PER_BUILDER-1:0] slots_build_closed,
    input logic [NUM_SLOTS-1:0] slots_build_passed,
    input logic [NUM_SLOTS-1:0] slots_build_decided,
    input logic [NUM_SLOTS-1:0] slots_build_reject,
    // channel timing of each slot, as broadcast
    input logic [NUM_SLOTS-1:0] bcast_build_timing,
    output logic build_slots_pass,
    output logic [SLOT_W-1:0] build_slots_pass_slot,
    // readout inputs of the row
    output logic [SLOT_W-1:0] evb_rin_meta_slot,
    input gt_rin_meta_t [LINKS_PER_BUILDER-1:0] rin_evb_meta,
    output logic [LINKS_PER_BUILDER-1:0] evb_rin_rd_req,
    output logic [LINKS_PER_BUILDER-1:0][SLOT_W-1:0] evb_rin_rd_slot,
    output logic [LINKS_PER_BUILDER-1:0][CHANNEL_W-1:0] evb_rin_rd_entry,
    input logic [LINKS_PER_BUILDER-1:0] rin_evb_rd_gnt,
    input logic [LINKS_PER_BUILDER-1:0][ENTRY_WORDS-1:0][WORD_W-1:0] rin_evb_rd_words,
    input logic [LINKS_PER_BUILDER-1:0] rin_evb_rd_double,
    // block FIFO
    input logic [BLOCK_PTR_W-1:0] fifo_build_base,
    input logic fifo_build_room,
    output logic [BLOCK_LEN_W-1:0] build_fifo_len,
    output logic build_fifo_reserve,
    output logic build_fifo_publish,
    output logic build_fifo_abort,
    output logic build_fifo_write,
    output logic [ROW_PTR_W-1:0] build_fifo_write_row,
    output logic [ROW_W-1:0] build_fifo_write_data
);

  localparam logic [7:0] Marker = BLOCK_MARKER + 8'(BUILDER);
  localparam int unsigned EntryTotalW = ENTRY_TOTAL_W + 2;

  typedef logic [ROW_WORDS-1:0][WORD_W-1:0] row_t;

  // slot of the builder
  gt_evb_build_e                                                        state_q;
  gt_evb_build_e                                                        state_next;
  logic                 [           SLOT_W-1:0]                         slot_q;
  logic                 [LINKS_PER_BUILDER-1:0]                         closed;
  logic                                                                 passed;
  logic                                                                 decided;
  logic                                                                 rejected;
  logic                                                                 start;
  logic                                                                 skip;
  logic                                                                 abort;
  logic                                                                 publish;
  logic                                                                 load;
  logic                                                                 lane_start;
  logic                                                                 room_ready_q;

  // event of the row
  logic                                                                 timing_q;
  gt_close_e            [LINKS_PER_BUILDER-1:0]                         status_q;
  logic                 [LINKS_PER_BUILDER-1:0][                   1:0] flag_q;
  logic                 [LINKS_PER_BUILDER-1:0][CHANNELS_PER_TOWER-1:0] mask_q;
  logic                 [LINKS_PER_BUILDER-1:0][CHANNELS_PER_TOWER-1:0] late_q;
  logic                 [LINKS_PER_BUILDER-1:0][   CHANNEL_COUNT_W-1:0] count;
  logic                 [LINKS_PER_BUILDER-1:0][   CHANNEL_COUNT_W-1:0] count_q;
  logic                 [LINKS_PER_BUILDER-1:0]                         nonempty;
  logic                 [    ENTRY_TOTAL_W-1:0]                         total;
  logic                 [      EntryTotalW-1:0]                         total_words;
  logic                 [      BLOCK_LEN_W-1:0]                         lead_beats;
  logic                 [      BLOCK_LEN_W-1:0]                         beats_q;
  logic                 [      BLOCK_PTR_W-1:0]                         base_q;
  logic                 [        BLOCK_LEN_W:0]                         span_beats;
  logic                 [      ROW_INDEX_W-1:0]                         rows_total_q;
  logic                 [      ROW_INDEX_W-1:0]                         last_row_q;

  // read lanes
  logic                 [       READ_LANES-1:0]                         lane_clear;
  logic                 [       READ_LANES-1:0][       LANE_TOWERS-1:0] lane_req;
  logic                 [       READ_LANES-1:0][         CHANNEL_W-1:0] lane_entry;
  logic                 [       READ_LANES-1:0][      LANE_COUNT_W-1:0] lane_count;
  gt_evb_entry_t        [       READ_LANES-1:0][                   1:0] lane_head;
  logic                 [       READ_LANES-1:0][                   1:0] lane_pop;

  // packer
  logic                                                                 packing_q;
  logic                 [    TOWER_INDEX_W-1:0]                         tower_q;
  logic                 [  CHANNEL_COUNT_W-1:0]                         remain_q;
  logic                 [LINKS_PER_BUILDER-1:0]                         ded_q;
  logic                 [    TOWER_INDEX_W-1:0]                         first_tower;
  logic                 [    TOWER_INDEX_W-1:0]                         next_tower;
  logic                                                                 has_next;
  logic                                                                 lane_sel;
  logic                 [                  1:0]                         space_kept;
  logic                 [                  1:0]                         take_limit;
  logic                 [                  1:0]                         take_kept;
  logic                 [                  1:0]                         take;
  logic                 [    2*ENTRY_WORDS-1:0][            WORD_W-1:0] in_words;
  logic                                                                 in_double;

  // row assembly
  logic                 [        ACC_WORDS-1:0][            WORD_W-1:0] acc_q;
  logic                 [        ACC_WORDS-1:0][            WORD_W-1:0] acc_kept;
  logic                 [        ACC_WORDS-1:0][            WORD_W-1:0] acc_shifted;
  logic                 [        ACC_WORDS-1:0][            WORD_W-1:0] acc_next;
  logic                 [        ACC_WORDS-1:0][            WORD_W-1:0] preload;
  logic                 [ TIMED_LEAD_WORDS-1:0][            WORD_W-1:0] lead;
  logic                 [           FILL_W-1:0]                         fill_q;
  logic                 [           FILL_W-1:0]                         fill_shifted;
  logic                 [           FILL_W-1:0]                         fill_after;
  logic                 [           FILL_W-1:0]                         preload_fill;
  logic                 [      ROW_INDEX_W-1:0]                         row_index_q;
  logic                                                                 emit_want;
  logic                                                                 emit;
  logic                                                                 to_head;
  row_t                                                                 emit_row;
  gt_evb_block_header_t                                                 header;
  gt_evb_tower_word_t   [LINKS_PER_BUILDER-1:0]                         tower_word;
  gt_evb_timing_word_t  [LINKS_PER_BUILDER-1:0]                         timing_word;

  // head rows, written last with the double-error bits
  row_t                 [        HEAD_ROWS-1:0]                         head_q;
  row_t                 [        HEAD_ROWS-1:0]                         head_patched;
  logic                 [                  1:0]                         head_step_q;
  logic                                                                 head_load;

  // RAM write register, written on even cycles
  logic                                                                 write_now;
  logic                                                                 write_free;
  logic                                                                 write_load;
  logic                 [      ROW_INDEX_W-1:0]                         write_index;
  row_t                                                                 write_source;
  logic                                                                 write_valid_q;
  logic                 [        ROW_PTR_W-1:0]                         write_row_q;
  row_t                                                                 write_data_q;
  logic                 [           BEAT_W-1:0]                         tail_q;
  logic                 [           BEAT_W-1:0]                         tail_next_q;

  // slot state
  assign closed = slots_build_closed[slot_q];
  assign passed = slots_build_passed[slot_q];
  assign decided = slots_build_decided[slot_q];
  assign rejected = decided && slots_build_reject[slot_q];

  assign start = state_q == BUILD_IDLE && !passed && !rejected && (&closed);
  assign skip = state_q == BUILD_IDLE && !passed && rejected;
  assign abort = state_q != BUILD_IDLE && rejected;
  assign publish = state_q == BUILD_WRITTEN && decided && !rejected;
  assign load = state_q == BUILD_ROOM && room_ready_q && fifo_build_room && !abort;

  // reads start as soon as the counts are known, also while waiting for room
  assign lane_start = state_q == BUILD_SIZE && !abort;

  always_comb begin
    state_next = state_q;
    case (state_q)
      BUILD_IDLE: begin
        if (start) begin
          state_next = BUILD_COUNT;
        end
      end
      BUILD_COUNT: begin
        state_next = BUILD_SIZE;
      end
      BUILD_SIZE: begin
        state_next = BUILD_ROOM;
      end
      BUILD_ROOM: begin
        if (room_ready_q && fifo_build_room) begin
          state_next = BUILD_FILL;
        end
      end
      BUILD_FILL: begin
        if (row_index_q == rows_total_q) begin
          state_next = BUILD_HEAD;
        end
      end
      BUILD_HEAD: begin
        if (head_step_q == 2'(HEAD_ROWS) && !write_valid_q) begin
          state_next = BUILD_WRITTEN;
        end
      end
      BUILD_WRITTEN: begin
        if (publish) begin
          state_next = BUILD_IDLE;
        end
      end
      default: begin
        state_next = BUILD_IDLE;
      end
    endcase
    if (abort) begin
      state_next = BUILD_IDLE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= BUILD_IDLE;
      slot_q  <= '0;
    end else if (tcd_resync) begin
      state_q <= BUILD_IDLE;
      slot_q  <= '0;
    end else begin
      state_q <= state_next;
      if (skip || abort || publish) begin
        slot_q <= slot_q + 1'b1;
      end
    end
  end

  // the block FIFO answers a new length one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_ready_q <= 1'b0;
    end else begin
      room_ready_q <= state_q == BUILD_ROOM;
    end
  end

  assign build_slots_pass = (skip || abort || publish) && !tcd_resync;
  assign build_slots_pass_slot = slot_q;
  assign evb_rin_meta_slot = slot_q;

  // link results, a link closed without data has no kept or late channels
  always_ff @(posedge clk) begin
    if (start) begin
      timing_q <= bcast_build_timing[slot_q];
      for (int link = 0; link < LINKS_PER_BUILDER; link++) begin
        status_q[link] <= rin_evb_meta[link].status;
        flag_q[link]   <= rin_evb_meta[link].flag;
        mask_q[link]   <= rin_evb_meta[link].status == CLOSE_OK ? rin_evb_meta[link].kept_mask : '0;
        late_q[link]   <= rin_evb_meta[link].status == CLOSE_OK ? rin_evb_meta[link].late_mask : '0;
      end
    end
  end

  // block size
  always_comb begin
    for (int link = 0; link < LINKS_PER_BUILDER; link++) begin
      count[link] = '0;
      for (int channel = 0; channel < CHANNELS_PER_TOWER; channel++) begin
        count[link] = count[link] + CHANNEL_COUNT_W'(mask_q[link][channel]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == BUILD_COUNT) begin
      count_q <= count;
    end
  end

  always_comb begin
    total = '0;
    for (int link = 0; link < LINKS_PER_BUILDER; link++) begin
      total = total + ENTRY_TOTAL_W'(count_q[link]);
    end
  end

  assign total_words = (EntryTotalW'(total) << 1) + EntryTotalW'(total);

  // the lead words take 9 words, or 17 with timing, so both end one word into a beat
  assign lead_beats  = timing_q ? BLOCK_LEN_W'(TIMED_LEAD_BEATS) : BLOCK_LEN_W'(LEAD_BEATS);

  always_ff @(posedge clk) begin
    if (state_q == BUILD_SIZE) begin
      beats_q <= BLOCK_LEN_W'(total_words >> 2) + lead_beats;
    end
  end

  // beats from the start of the first row to the end of the block
  assign span_beats = (BLOCK_LEN_W + 1)'(fifo_build_base[0]) + (BLOCK_LEN_W + 1)'(beats_q);

  assign build_fifo_len = beats_q;
  assign build_fifo_reserve = load;
  assign build_fifo_publish = publish;
  assign build_fifo_abort = abort;

  always_ff @(posedge clk) begin
    if (load) begin
      base_q       <= fifo_build_base;
      rows_total_q <= ROW_INDEX_W'((span_beats + 1'b1) >> 1);
      last_row_q   <= ROW_INDEX_W'((span_beats - 1'b1) >> 1);
    end
  end

  // tower order of the channel words
  for (genvar link = 0; link < LINKS_PER_BUILDER; link++) begin : g_nonempty
    assign nonempty[link] = count_q[link] != '0;
  end

  always_comb begin
    first_tower = '0;
    next_tower  = '0;
    has_next    = 1'b0;
    for (int link = LINKS_PER_BUILDER - 1; link >= 0; link--) begin
      if (nonempty[link]) begin
        first_tower = TOWER_INDEX_W'(link);
      end
      if (nonempty[link] && TOWER_INDEX_W'(link) > tower_q) begin
        next_tower = TOWER_INDEX_W'(link);
        has_next   = 1'b1;
      end
    end
  end

  // read lanes, lane l owns towers l, l + 2, l + 4 and l + 6
  for (genvar lane = 0; lane < READ_LANES; lane++) begin : g_lane
    logic [LANE_TOWERS-1:0][CHANNEL_COUNT_W-1:0]             lane_tower_count;
    logic [LANE_TOWERS-1:0]                                  lane_gnt;
    logic [LANE_TOWERS-1:0][    ENTRY_WORDS-1:0][WORD_W-1:0] lane_words;
    logic [LANE_TOWERS-1:0]                                  lane_double;

    for (genvar tower = 0; tower < LANE_TOWERS; tower++) begin : g_tower
      localparam int unsigned Link = READ_LANES * tower + lane;
      assign lane_tower_count[tower] = count_q[Link];
      assign lane_gnt[tower] = rin_evb_rd_gnt[Link];
      assign lane_words[tower] = rin_evb_rd_words[Link];
      assign lane_double[tower] = rin_evb_rd_double[Link];
      assign evb_rin_rd_req[Link] = lane_req[lane][tower];
      assign evb_rin_rd_entry[Link] = lane_entry[lane];
      assign evb_rin_rd_slot[Link] = slot_q;
    end

    assign lane_clear[lane] = tcd_resync || abort;

    gt_evb_lane u_lane (
        .clk               (clk),
        .rst_n             (rst_n),
        .build_lane_clear  (lane_clear[lane]),
        .build_lane_start  (lane_start),
        .build_lane_count  (lane_tower_count),
        .lane_rin_rd_req   (lane_req[lane]),
        .lane_rin_rd_entry (lane_entry[lane]),
        .rin_lane_rd_gnt   (lane_gnt),
        .rin_lane_rd_words (lane_words),
        .rin_lane_rd_double(lane_double),
        .lane_pack_count   (lane_count[lane]),
        .lane_pack_entry   (lane_head[lane]),
        .pack_lane_pop     (lane_pop[lane])
    );
  end

  // Block header, tower words and timing words, double-error bits come later.
  // Timing words past the fill of an event without timing are overwritten or
  // cut from the row, so they are not cleared.
  assign header.marker = Marker;
  assign header.beats  = beats_q;
  for (genvar link = 0; link < LINKS_PER_BUILDER; link++) begin : g_words
    assign header.status[link] = status_q[link];
    assign tower_word[link].flag = flag_q[link];
    assign tower_word[link].ded = 1'b0;
    assign tower_word[link].zero = '0;
    assign tower_word[link].kept_mask = mask_q[link];
    assign timing_word[link].zero = '0;
    assign timing_word[link].late_mask = late_q[link];
  end

  always_comb begin
    lead[0] = header;
    for (int link = 0; link < LINKS_PER_BUILDER; link++) begin
      lead[1+link] = tower_word[link];
      lead[LEAD_WORDS+link] = timing_word[link];
    end
  end

  // A block that starts on an odd beat shares its first row with the last
  // beat of the block before it, so that beat is written again from tail_q.
  always_comb begin
    preload = '0;
    if (fifo_build_base[0]) begin
      for (int word = 0; word < BEAT_WORDS; word++) begin
        preload[word] = tail_q[word*WORD_W+:WORD_W];
      end
      for (int word = 0; word < TIMED_LEAD_WORDS; word++) begin
        preload[BEAT_WORDS+word] = lead[word];
      end
      preload_fill = timing_q ? FILL_W'(BEAT_WORDS + TIMED_LEAD_WORDS) :
          FILL_W'(BEAT_WORDS + LEAD_WORDS);
    end else begin
      for (int word = 0; word < TIMED_LEAD_WORDS; word++) begin
        preload[word] = lead[word];
      end
      preload_fill = timing_q ? FILL_W'(TIMED_LEAD_WORDS) : FILL_W'(LEAD_WORDS);
    end
  end

  // row emission
  assign write_now = write_valid_q && !cycle_odd;
  assign write_free = !write_valid_q || write_now;
  assign to_head = row_index_q < ROW_INDEX_W'(HEAD_ROWS);
  assign emit_want = fill_q >= FILL_W'(ROW_WORDS) || (!packing_q && fill_q != '0);
  assign emit = state_q == BUILD_FILL && emit_want && (to_head || write_free);

  always_comb begin
    for (int word = 0; word < ROW_WORDS; word++) begin
      emit_row[word] = FILL_W'(word) < fill_q ? acc_q[word] : '0;
    end
  end

  // The fill, the take and the landing places of new words are worked out
  // both without and with an emitted row, and the emit only picks one, so it
  // stays off the long select paths of the accumulator.
  assign fill_shifted = fill_q >= FILL_W'(ROW_WORDS) ? fill_q - FILL_W'(ROW_WORDS) : '0;
  assign fill_after = emit ? fill_shifted : fill_q;

  // entries taken this cycle, at most two of the current tower
  assign lane_sel = tower_q[0];

  always_comb begin
    take_limit = 2'd2;
    if (remain_q < CHANNEL_COUNT_W'(take_limit)) begin
      take_limit = 2'(remain_q);
    end
    if (lane_count[lane_sel] < LANE_COUNT_W'(take_limit)) begin
      take_limit = 2'(lane_count[lane_sel]);
    end
    if (state_q != BUILD_FILL || !packing_q) begin
      take_limit = '0;
    end
  end

  // an emitted row always leaves room for two entries
  always_comb begin
    if (fill_q <= FILL_W'(ACC_WORDS - 2 * ENTRY_WORDS)) begin
      space_kept = 2'd2;
    end else if (fill_q <= FILL_W'(ACC_WORDS - ENTRY_WORDS)) begin
      space_kept = 2'd1;
    end else begin
      space_kept = 2'd0;
    end
    take_kept = space_kept < take_limit ? space_kept : take_limit;
  end

  assign take = emit ? take_limit : take_kept;

  always_comb begin
    lane_pop = '0;
    lane_pop[lane_sel] = take;
  end

  always_comb begin
    for (int word = 0; word < ENTRY_WORDS; word++) begin
      in_words[word] = lane_head[lane_sel][0].words[word];
      in_words[ENTRY_WORDS+word] = lane_head[lane_sel][1].words[word];
    end
  end

  assign in_double = (take != '0 && lane_head[lane_sel][0].double_error) ||
      (take == 2'd2 && lane_head[lane_sel][1].double_error);

  always_comb begin
    for (int word = 0; word < ACC_WORDS; word++) begin
      acc_kept[word] = acc_q[word];
      if (word + ROW_WORDS < ACC_WORDS) begin
        acc_shifted[word] = acc_q[word+ROW_WORDS];
      end else begin
        acc_shifted[word] = '0;
      end
      for (int index = 0; index < 2 * ENTRY_WORDS; index++) begin
        if (index < ENTRY_WORDS * int'(take_kept) && FILL_W'(word) == fill_q + FILL_W'(index)) begin
          acc_kept[word] = in_words[index];
        end
        if (index < ENTRY_WORDS * int'(take_limit) &&
            FILL_W'(word) == fill_shifted + FILL_W'(index)) begin
          acc_shifted[word] = in_words[index];
        end
      end
      acc_next[word] = emit ? acc_shifted[word] : acc_kept[word];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packing_q   <= 1'b0;
      tower_q     <= '0;
      remain_q    <= '0;
      ded_q       <= '0;
      fill_q      <= '0;
      row_index_q <= '0;
    end else if (tcd_resync || abort) begin
      packing_q   <= 1'b0;
      fill_q      <= '0;
      row_index_q <= '0;
    end else if (load) begin
      packing_q   <= |nonempty;
      tower_q     <= first_tower;
      remain_q    <= count_q[first_tower];
      ded_q       <= '0;
      fill_q      <= preload_fill;
      row_index_q <= '0;
    end else if (state_q == BUILD_FILL) begin
      fill_q <= fill_after + FILL_W'(ENTRY_WORDS * int'(take));
      if (emit) begin
        row_index_q <= row_index_q + 1'b1;
      end
      if (take != '0) begin
        ded_q[tower_q] <= ded_q[tower_q] || in_double;
        if (remain_q == CHANNEL_COUNT_W'(take)) begin
          packing_q <= has_next;
          tower_q   <= next_tower;
          remain_q  <= count_q[next_tower];
        end else begin
          remain_q <= remain_q - CHANNEL_COUNT_W'(take);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      acc_q <= preload;
    end else if (state_q == BUILD_FILL) begin
      acc_q <= acc_next;
    end
  end

  always_ff @(posedge clk) begin
    if (emit && to_head) begin
      head_q[row_index_q[0]] <= emit_row;
    end
  end

  // head rows with the double-error bits of the towers
  always_comb begin
    head_patched = head_q;
    for (int link = 0; link < LINKS_PER_BUILDER; link++) begin
      if (base_q[0]) begin
        head_patched[(BEAT_WORDS+1+link)/ROW_WORDS][(BEAT_WORDS+1+link)%ROW_WORDS][DED_BIT] =
            head_q[(BEAT_WORDS+1+link)/ROW_WORDS][(BEAT_WORDS+1+link)%ROW_WORDS][DED_BIT] ||
            ded_q[link];
      end else begin
        head_patched[(1+link)/ROW_WORDS][(1+link)%ROW_WORDS][DED_BIT] =
            head_q[(1+link)/ROW_WORDS][(1+link)%ROW_WORDS][DED_BIT] || ded_q[link];
      end
    end
  end

  assign head_load = state_q == BUILD_HEAD && head_step_q < 2'(HEAD_ROWS) && write_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_step_q <= '0;
    end else if (tcd_resync || abort || load) begin
      head_step_q <= '0;
    end else if (head_load) begin
      head_step_q <= head_step_q + 1'b1;
    end
  end

  // RAM write register
  assign write_load   = (emit && !to_head) || head_load;
  assign write_index  = head_load ? ROW_INDEX_W'(head_step_q) : row_index_q;
  assign write_source = head_load ? head_patched[head_step_q[0]] : emit_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else if (tcd_resync || abort) begin
      write_valid_q <= 1'b0;
    end else if (write_load) begin
      write_valid_q <= 1'b1;
    end else if (write_now) begin
      write_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (write_load) begin
      write_row_q  <= base_q[ROW_PTR_W:1] + ROW_PTR_W'(write_index);
      write_data_q <= write_source;
    end
  end

  assign build_fifo_write = write_now;
  assign build_fifo_write_row = write_row_q;
  assign build_fifo_write_data = write_data_q;

  // last beat of the block, kept for a next block that starts on an odd beat
  always_ff @(posedge clk) begin
    if (write_load && write_index == last_row_q) begin
      tail_next_q <= write_source[BEAT_WORDS-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (publish) begin
      tail_q <= tail_next_q;
    end
  end

endmodule
