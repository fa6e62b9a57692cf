module gt_evb_build_m52_fv
  import gt_pkg::*;
  import gt_evb_pkg::*;
#(
    parameter bit CHECK_STATE = 1
) (
    input logic clk,
    input logic rst_n,
    input logic tcd_resync,
    input logic cycle_odd,
    input logic [NUM_SLOTS-1:0][LINKS_PER_BUILDER-1:0] slots_build_closed,
    input logic [NUM_SLOTS-1:0] slots_build_passed,
    input logic [NUM_SLOTS-1:0] slots_build_decided,
    input logic [NUM_SLOTS-1:0] slots_build_reject,
    input logic [NUM_SLOTS-1:0] bcast_build_timing,
    input gt_rin_meta_t [LINKS_PER_BUILDER-1:0] rin_evb_meta,
    input logic [LINKS_PER_BUILDER-1:0] rin_evb_rd_gnt,
    input logic [LINKS_PER_BUILDER-1:0][ENTRY_WORDS-1:0][WORD_W-1:0] rin_evb_rd_words,
    input logic [LINKS_PER_BUILDER-1:0] rin_evb_rd_double,
    input logic [BLOCK_PTR_W-1:0] fifo_build_base,
    input logic fifo_build_room
);

  typedef struct packed {
    logic                                        pass;
    logic [SLOT_W-1:0]                           pass_slot;
    logic [SLOT_W-1:0]                           meta_slot;
    logic [LINKS_PER_BUILDER-1:0]                rd_req;
    logic [LINKS_PER_BUILDER-1:0][SLOT_W-1:0]    rd_slot;
    logic [LINKS_PER_BUILDER-1:0][CHANNEL_W-1:0] rd_entry;
    logic [BLOCK_LEN_W-1:0]                      len;
    logic                                        reserve;
    logic                                        publish;
    logic                                        abort;
    logic                                        write;
    logic [ROW_PTR_W-1:0]                        write_row;
    logic [ROW_W-1:0]                            write_data;
  } outputs_t;

  outputs_t product;
  outputs_t mutant;

  // product builder
  gt_evb_build u_product (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tcd_resync           (tcd_resync),
      .cycle_odd            (cycle_odd),
      .slots_build_closed   (slots_build_closed),
      .slots_build_passed   (slots_build_passed),
      .slots_build_decided  (slots_build_decided),
      .slots_build_reject   (slots_build_reject),
      .bcast_build_timing   (bcast_build_timing),
      .build_slots_pass     (product.pass),
      .build_slots_pass_slot(product.pass_slot),
      .evb_rin_meta_slot    (product.meta_slot),
      .rin_evb_meta         (rin_evb_meta),
      .evb_rin_rd_req       (product.rd_req),
      .evb_rin_rd_slot      (product.rd_slot),
      .evb_rin_rd_entry     (product.rd_entry),
      .rin_evb_rd_gnt       (rin_evb_rd_gnt),
      .rin_evb_rd_words     (rin_evb_rd_words),
      .rin_evb_rd_double    (rin_evb_rd_double),
      .fifo_build_base      (fifo_build_base),
      .fifo_build_room      (fifo_build_room),
      .build_fifo_len       (product.len),
      .build_fifo_reserve   (product.reserve),
      .build_fifo_publish   (product.publish),
      .build_fifo_abort     (product.abort),
      .build_fifo_write     (product.write),
      .build_fifo_write_row (product.write_row),
      .build_fifo_write_data(product.write_data)
  );

  // mutated copy, same inputs
  gt_evb_build_m52 u_mutant (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tcd_resync           (tcd_resync),
      .cycle_odd            (cycle_odd),
      .slots_build_closed   (slots_build_closed),
      .slots_build_passed   (slots_build_passed),
      .slots_build_decided  (slots_build_decided),
      .slots_build_reject   (slots_build_reject),
      .bcast_build_timing   (bcast_build_timing),
      .build_slots_pass     (mutant.pass),
      .build_slots_pass_slot(mutant.pass_slot),
      .evb_rin_meta_slot    (mutant.meta_slot),
      .rin_evb_meta         (rin_evb_meta),
      .evb_rin_rd_req       (mutant.rd_req),
      .evb_rin_rd_slot      (mutant.rd_slot),
      .evb_rin_rd_entry     (mutant.rd_entry),
      .rin_evb_rd_gnt       (rin_evb_rd_gnt),
      .rin_evb_rd_words     (rin_evb_rd_words),
      .rin_evb_rd_double    (rin_evb_rd_double),
      .fifo_build_base      (fifo_build_base),
      .fifo_build_room      (fifo_build_room),
      .build_fifo_len       (mutant.len),
      .build_fifo_reserve   (mutant.reserve),
      .build_fifo_publish   (mutant.publish),
      .build_fifo_abort     (mutant.abort),
      .build_fifo_write     (mutant.write),
      .build_fifo_write_row (mutant.write_row),
      .build_fifo_write_data(mutant.write_data)
  );

  // state of the two builders outside the accumulator
  typedef struct packed {
    gt_evb_build_e                                        state;
    logic [SLOT_W-1:0]                                    slot;
    logic                                                 room_ready;
    logic                                                 timing;
    gt_close_e [LINKS_PER_BUILDER-1:0]                    status;
    logic [LINKS_PER_BUILDER-1:0][1:0]                    flag;
    logic [LINKS_PER_BUILDER-1:0][CHANNELS_PER_TOWER-1:0] mask;
    logic [LINKS_PER_BUILDER-1:0][CHANNELS_PER_TOWER-1:0] late;
    logic [LINKS_PER_BUILDER-1:0][CHANNEL_COUNT_W-1:0]    count;
    logic [BLOCK_LEN_W-1:0]                               beats;
    logic [BLOCK_PTR_W-1:0]                               base;
    logic [ROW_INDEX_W-1:0]                               rows_total;
    logic [ROW_INDEX_W-1:0]                               last_row;
    logic                                                 packing;
    logic [TOWER_INDEX_W-1:0]                             tower;
    logic [CHANNEL_COUNT_W-1:0]                           remain;
    logic [LINKS_PER_BUILDER-1:0]                         ded;
    logic [FILL_W-1:0]                                    fill;
    logic [ROW_INDEX_W-1:0]                               row_index;
    logic [HEAD_ROWS-1:0][ROW_W-1:0]                      head;
    logic [1:0]                                           head_step;
    logic                                                 write_valid;
    logic [ROW_PTR_W-1:0]                                 write_row;
    logic [ROW_W-1:0]                                     write_data;
    logic [BEAT_W-1:0]                                    tail;
    logic [BEAT_W-1:0]                                    tail_next;
  } build_state_t;

  typedef struct packed {
    logic                    busy;
    logic [LANE_TOWER_W-1:0] tower;
    logic [CHANNEL_W-1:0]    entry;
    logic                    req;
    logic [LANE_TOWER_W-1:0] req_tower;
    logic [CHANNEL_W-1:0]    req_entry;
    logic                    fetch1;
    logic [LANE_TOWER_W-1:0] fetch1_tower;
    logic                    fetch2;
    logic [LANE_TOWER_W-1:0] fetch2_tower;
    logic [LANE_PTR_W-1:0]   write_ptr;
    logic [LANE_PTR_W-1:0]   read_ptr;
    logic [LANE_COUNT_W-1:0] count;
  } lane_state_t;

  build_state_t                                   product_state;
  build_state_t                                   mutant_state;
  logic          [ ACC_WORDS-1:0][    WORD_W-1:0] product_acc;
  logic          [ ACC_WORDS-1:0][    WORD_W-1:0] mutant_acc;
  lane_state_t   [READ_LANES-1:0]                 product_lane;
  lane_state_t   [READ_LANES-1:0]                 mutant_lane;
  gt_evb_entry_t [READ_LANES-1:0][LANE_DEPTH-1:0] product_buffer;
  gt_evb_entry_t [READ_LANES-1:0][LANE_DEPTH-1:0] mutant_buffer;

  assign product_state = '{
          state: u_product.state_q,
          slot: u_product.slot_q,
          room_ready: u_product.room_ready_q,
          timing: u_product.timing_q,
          status: u_product.status_q,
          flag: u_product.flag_q,
          mask: u_product.mask_q,
          late: u_product.late_q,
          count: u_product.count_q,
          beats: u_product.beats_q,
          base: u_product.base_q,
          rows_total: u_product.rows_total_q,
          last_row: u_product.last_row_q,
          packing: u_product.packing_q,
          tower: u_product.tower_q,
          remain: u_product.remain_q,
          ded: u_product.ded_q,
          fill: u_product.fill_q,
          row_index: u_product.row_index_q,
          head: u_product.head_q,
          head_step: u_product.head_step_q,
          write_valid: u_product.write_valid_q,
          write_row: u_product.write_row_q,
          write_data: u_product.write_data_q,
          tail: u_product.tail_q,
          tail_next: u_product.tail_next_q
      };

  assign mutant_state = '{
          state: u_mutant.state_q,
          slot: u_mutant.slot_q,
          room_ready: u_mutant.room_ready_q,
          timing: u_mutant.timing_q,
          status: u_mutant.status_q,
          flag: u_mutant.flag_q,
          mask: u_mutant.mask_q,
          late: u_mutant.late_q,
          count: u_mutant.count_q,
          beats: u_mutant.beats_q,
          base: u_mutant.base_q,
          rows_total: u_mutant.rows_total_q,
          last_row: u_mutant.last_row_q,
          packing: u_mutant.packing_q,
          tower: u_mutant.tower_q,
          remain: u_mutant.remain_q,
          ded: u_mutant.ded_q,
          fill: u_mutant.fill_q,
          row_index: u_mutant.row_index_q,
          head: u_mutant.head_q,
          head_step: u_mutant.head_step_q,
          write_valid: u_mutant.write_valid_q,
          write_row: u_mutant.write_row_q,
          write_data: u_mutant.write_data_q,
          tail: u_mutant.tail_q,
          tail_next: u_mutant.tail_next_q
      };

  assign product_acc = u_product.acc_q;
  assign mutant_acc = u_mutant.acc_q;

  // read lanes of both builders
  for (genvar lane = 0; lane < READ_LANES; lane++) begin : g_lane
    assign product_lane[lane] = '{
            busy: u_product.g_lane[lane].u_lane.busy_q,
            tower: u_product.g_lane[lane].u_lane.tower_q,
            entry: u_product.g_lane[lane].u_lane.entry_q,
            req: u_product.g_lane[lane].u_lane.req_q,
            req_tower: u_product.g_lane[lane].u_lane.req_tower_q,
            req_entry: u_product.g_lane[lane].u_lane.req_entry_q,
            fetch1: u_product.g_lane[lane].u_lane.fetch1_q,
            fetch1_tower: u_product.g_lane[lane].u_lane.fetch1_tower_q,
            fetch2: u_product.g_lane[lane].u_lane.fetch2_q,
            fetch2_tower: u_product.g_lane[lane].u_lane.fetch2_tower_q,
            write_ptr: u_product.g_lane[lane].u_lane.write_ptr_q,
            read_ptr: u_product.g_lane[lane].u_lane.read_ptr_q,
            count: u_product.g_lane[lane].u_lane.count_q
        };
    assign mutant_lane[lane] = '{
            busy: u_mutant.g_lane[lane].u_lane.busy_q,
            tower: u_mutant.g_lane[lane].u_lane.tower_q,
            entry: u_mutant.g_lane[lane].u_lane.entry_q,
            req: u_mutant.g_lane[lane].u_lane.req_q,
            req_tower: u_mutant.g_lane[lane].u_lane.req_tower_q,
            req_entry: u_mutant.g_lane[lane].u_lane.req_entry_q,
            fetch1: u_mutant.g_lane[lane].u_lane.fetch1_q,
            fetch1_tower: u_mutant.g_lane[lane].u_lane.fetch1_tower_q,
            fetch2: u_mutant.g_lane[lane].u_lane.fetch2_q,
            fetch2_tower: u_mutant.g_lane[lane].u_lane.fetch2_tower_q,
            write_ptr: u_mutant.g_lane[lane].u_lane.write_ptr_q,
            read_ptr: u_mutant.g_lane[lane].u_lane.read_ptr_q,
            count: u_mutant.g_lane[lane].u_lane.count_q
        };
    for (genvar entry = 0; entry < LANE_DEPTH; entry++) begin : g_entry
      assign product_buffer[lane][entry] = u_product.g_lane[lane].u_lane.buffer_q[entry];
      assign mutant_buffer[lane][entry]  = u_mutant.g_lane[lane].u_lane.buffer_q[entry];
    end
  end

  // both copies power up alike and start in reset
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;

  always @(*) begin
    if (!started_q) begin
      assume (!rst_n);
      assume (mutant_state == product_state);
      assume (mutant_acc == product_acc);
      assume (mutant_lane == product_lane);
      assume (mutant_buffer == product_buffer);
    end
  end

  // every output in every cycle
  always @(*) begin
    assert (mutant == product);
  end

  // Lemmas for the induction, the same state except accumulator words at or
  // past the fill. The search for a counterexample leaves them out, so that
  // only an output can fail there.
  if (CHECK_STATE) begin : g_state
    always @(*) begin
      assert (mutant_state == product_state);
      assert (mutant_lane == product_lane);
      assert (mutant_buffer == product_buffer);
      for (int word = 0; word < ACC_WORDS; word++) begin
        if (FILL_W'(word) < product_state.fill) begin
          assert (mutant_acc[word] == product_acc[word]);
        end
      end
    end
  end

endmodule
