module gt_evb_build_chk
  import gt_pkg::*;
  import gt_evb_pkg::*;
// verilator lint_off UNUSEDSIGNAL
// a checker reads only the fields that it checks
(
    input logic                                                          clk,
    input logic                                                          rst_n,
    input logic                                                          tcd_resync,
    input gt_evb_build_e                                                 state_q,
    input logic          [           SLOT_W-1:0]                         slot_q,
    input logic          [        NUM_SLOTS-1:0][ LINKS_PER_BUILDER-1:0] slots_build_closed,
    input logic          [        NUM_SLOTS-1:0]                         slots_build_passed,
    input logic          [        NUM_SLOTS-1:0]                         slots_build_decided,
    input logic          [        NUM_SLOTS-1:0]                         slots_build_reject,
    input logic                                                          build_fifo_publish,
    input gt_close_e     [LINKS_PER_BUILDER-1:0]                         status_q,
    input logic                                                          timing_q,
    input logic          [LINKS_PER_BUILDER-1:0][CHANNELS_PER_TOWER-1:0] mask_q,
    input logic          [LINKS_PER_BUILDER-1:0][CHANNELS_PER_TOWER-1:0] late_q,
    input logic          [      BLOCK_LEN_W-1:0]                         beats_q,
    input logic                                                          load,
    input logic          [      BLOCK_PTR_W-1:0]                         fifo_build_base,
    input logic          [        ACC_WORDS-1:0][            WORD_W-1:0] preload,
    input logic          [           FILL_W-1:0]                         preload_fill,
    input logic          [LINKS_PER_BUILDER-1:0][   CHANNEL_COUNT_W-1:0] count_q,
    input logic          [LINKS_PER_BUILDER-1:0]                         evb_rin_rd_req,
    input logic          [LINKS_PER_BUILDER-1:0][            SLOT_W-1:0] evb_rin_rd_slot,
    input logic          [LINKS_PER_BUILDER-1:0][         CHANNEL_W-1:0] evb_rin_rd_entry,
    input logic                                                          packing_q,
    input logic          [           FILL_W-1:0]                         fill_q,
    input logic          [      ROW_INDEX_W-1:0]                         row_index_q,
    input logic          [      ROW_INDEX_W-1:0]                         rows_total_q,
    input logic          [       READ_LANES-1:0][      LANE_COUNT_W-1:0] lane_count
);
  // verilator lint_on UNUSEDSIGNAL

  // the first edge can come at time zero, before the inputs are driven
  bit started_q;
  always_ff @(posedge clk) started_q <= 1'b1;

  logic read_wrong;

  always_comb begin
    read_wrong = 1'b0;
    for (int link = 0; link < LINKS_PER_BUILDER; link++) begin
      if (evb_rin_rd_req[link] && (!slots_build_closed[evb_rin_rd_slot[link]][link] ||
          evb_rin_rd_slot[link] != slot_q || status_q[link] != CLOSE_OK ||
          CHANNEL_COUNT_W'(evb_rin_rd_entry[link]) >= count_q[link] ||
          (state_q != BUILD_ROOM && state_q != BUILD_FILL && state_q != BUILD_HEAD))) begin
        read_wrong = 1'b1;
      end
    end
  end

  control_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> !$isunknown(
      {state_q, slot_q, evb_rin_rd_req, build_fifo_publish}
  ));

  // derandomizer reads
  read_closed_ok_a :
  assert property (@(posedge clk) disable iff (!rst_n) !read_wrong)
  else $error("derandomizer read of a slot or entry that is not closed with data");

  // publish
  publish_accepted_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      build_fifo_publish |-> slots_build_decided[slot_q] && !slots_build_reject[slot_q] &&
      !slots_build_passed[slot_q])
  else $error("block published without an accept decision, or twice");

  publish_complete_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      build_fifo_publish |-> !packing_q && fill_q == '0 && row_index_q == rows_total_q &&
      lane_count == '0)
  else $error("block published before it was written");

  rows_in_block_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == BUILD_FILL |-> row_index_q <= rows_total_q)
  else $error("block longer than its header says");

  rows_match_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == BUILD_FILL && row_index_q == rows_total_q |-> !packing_q && fill_q == '0)
  else $error("block data left over after its last row");

  // Block layout: the header word, eight tower words, with timing eight timing
  // words, then three words per kept channel, padded to whole beats.
  int unsigned kept_total;
  int unsigned block_words;
  int unsigned lead_offset;
  logic timing_words_wrong;

  always_comb begin
    kept_total = 0;
    for (int link = 0; link < LINKS_PER_BUILDER; link++) begin
      kept_total += int'(count_q[link]);
    end
    block_words = 1 + LINKS_PER_BUILDER + (timing_q ? LINKS_PER_BUILDER : 0) + 3 * kept_total;
    lead_offset = fifo_build_base[0] ? BEAT_WORDS : 0;
    timing_words_wrong = 1'b0;
    for (int link = 0; link < LINKS_PER_BUILDER; link++) begin
      if (preload[lead_offset+1+LINKS_PER_BUILDER+link] != {7'b0, late_q[link]}) begin
        timing_words_wrong = 1'b1;
      end
    end
  end

  block_length_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == BUILD_ROOM |-> 32'(beats_q) == (block_words + 3) >> 2)
  else $error("block of %0d beats, timing %0d", beats_q, timing_q);

  lead_fill_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      load |-> 32'(preload_fill) == lead_offset + 1 + LINKS_PER_BUILDER
      + (timing_q ? LINKS_PER_BUILDER : 0))
  else $error("block starts with %0d lead words, timing %0d", preload_fill, timing_q);

  timing_words_a :
  assert property (@(posedge clk) disable iff (!rst_n) load && timing_q |-> !timing_words_wrong)
  else $error("timing words differ from the late masks");

  // links closed without data
  for (genvar link = 0; link < LINKS_PER_BUILDER; link++) begin : g_link
    closed_empty_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        state_q != BUILD_IDLE && status_q[link] != CLOSE_OK |-> mask_q[link] == '0
        && late_q[link] == '0)
    else $error("link %0d closed without data has kept or late channels", link);
  end

  // the take of an emitting cycle assumes that an emitted row leaves room for two entries
  fill_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) fill_q <= FILL_W'(ACC_WORDS))
  else $error("accumulator filled past its size");

endmodule

bind gt_evb_build gt_evb_build_chk u_gt_evb_build_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .tcd_resync         (tcd_resync),
    .state_q            (state_q),
    .slot_q             (slot_q),
    .slots_build_closed (slots_build_closed),
    .slots_build_passed (slots_build_passed),
    .slots_build_decided(slots_build_decided),
    .slots_build_reject (slots_build_reject),
    .build_fifo_publish (build_fifo_publish),
    .status_q           (status_q),
    .timing_q           (timing_q),
    .mask_q             (mask_q),
    .late_q             (late_q),
    .beats_q            (beats_q),
    .load               (load),
    .fifo_build_base    (fifo_build_base),
    .preload            (preload),
    .preload_fill       (preload_fill),
    .count_q            (count_q),
    .evb_rin_rd_req     (evb_rin_rd_req),
    .evb_rin_rd_slot    (evb_rin_rd_slot),
    .evb_rin_rd_entry   (evb_rin_rd_entry),
    .packing_q          (packing_q),
    .fill_q             (fill_q),
    .row_index_q        (row_index_q),
    .rows_total_q       (rows_total_q),
    .lane_count         (lane_count)
);
