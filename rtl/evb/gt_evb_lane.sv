module gt_evb_lane
  import gt_pkg::*;
  import gt_evb_pkg::*;
(
    input  logic                                                              clk,
    input  logic                                                              rst_n,
    input  logic                                                              build_lane_clear,
    input  logic                                                              build_lane_start,
    input  logic          [ LANE_TOWERS-1:0][CHANNEL_COUNT_W-1:0]             build_lane_count,
    // derandomizers of the lane's towers
    output logic          [ LANE_TOWERS-1:0]                                  lane_rin_rd_req,
    output logic          [   CHANNEL_W-1:0]                                  lane_rin_rd_entry,
    input  logic          [ LANE_TOWERS-1:0]                                  rin_lane_rd_gnt,
    input  logic          [ LANE_TOWERS-1:0][    ENTRY_WORDS-1:0][WORD_W-1:0] rin_lane_rd_words,
    input  logic          [ LANE_TOWERS-1:0]                                  rin_lane_rd_double,
    // entries in read order, two visible at the head
    output logic          [LANE_COUNT_W-1:0]                                  lane_pack_count,
    output gt_evb_entry_t [             1:0]                                  lane_pack_entry,
    input  logic          [             1:0]                                  pack_lane_pop
);

  logic          [   LANE_TOWERS-1:0] nonempty;
  logic          [   LANE_TOWERS-1:0] next_towers;
  logic                               has_next;
  logic          [  LANE_TOWER_W-1:0] next_tower;
  logic          [  LANE_TOWER_W-1:0] first_tower;

  logic                               busy_q;
  logic          [  LANE_TOWER_W-1:0] tower_q;
  logic          [     CHANNEL_W-1:0] entry_q;
  logic                               last_entry;

  logic                               req_q;
  logic          [  LANE_TOWER_W-1:0] req_tower_q;
  logic          [     CHANNEL_W-1:0] req_entry_q;
  logic                               granted;
  logic          [LANE_COUNT_W+1-1:0] committed;
  logic                               issue;

  logic                               fetch1_q;
  logic          [  LANE_TOWER_W-1:0] fetch1_tower_q;
  logic                               fetch2_q;
  logic          [  LANE_TOWER_W-1:0] fetch2_tower_q;

  gt_evb_entry_t                      buffer_q       [LANE_DEPTH];
  logic          [    LANE_PTR_W-1:0] write_ptr_q;
  logic          [    LANE_PTR_W-1:0] read_ptr_q;
  logic          [  LANE_COUNT_W-1:0] count_q;

  // towers with kept channels, in order
  for (genvar tower = 0; tower < LANE_TOWERS; tower++) begin : g_tower
    assign nonempty[tower] = build_lane_count[tower] != '0;
  end

  always_comb begin
    next_towers = '0;
    next_tower  = '0;
    first_tower = '0;
    for (int tower = LANE_TOWERS - 1; tower >= 0; tower--) begin
      if (nonempty[tower] && LANE_TOWER_W'(tower) > tower_q) begin
        next_towers[tower] = 1'b1;
        next_tower = LANE_TOWER_W'(tower);
      end
      if (nonempty[tower]) begin
        first_tower = LANE_TOWER_W'(tower);
      end
    end
  end

  assign has_next = |next_towers;

  // requests, held until granted, within the buffer credit
  assign granted = req_q && rin_lane_rd_gnt[req_tower_q];
  assign committed = (LANE_COUNT_W + 1)'(count_q) + (LANE_COUNT_W + 1)'(fetch1_q) +
      (LANE_COUNT_W + 1)'(fetch2_q) + (LANE_COUNT_W + 1)'(req_q);
  assign issue = busy_q && (!req_q || granted) && committed < (LANE_COUNT_W + 1)'(LANE_DEPTH);
  assign last_entry = entry_q + 1'b1 == build_lane_count[tower_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q  <= 1'b0;
      tower_q <= '0;
      entry_q <= '0;
    end else if (build_lane_clear) begin
      busy_q <= 1'b0;
    end else if (build_lane_start) begin
      busy_q  <= |nonempty;
      tower_q <= first_tower;
      entry_q <= '0;
    end else if (issue) begin
      if (!last_entry) begin
        entry_q <= entry_q + 1'b1;
      end else begin
        busy_q  <= has_next;
        tower_q <= next_tower;
        entry_q <= '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q       <= 1'b0;
      req_tower_q <= '0;
      req_entry_q <= '0;
    end else if (build_lane_clear) begin
      req_q <= 1'b0;
    end else if (issue) begin
      req_q       <= 1'b1;
      req_tower_q <= tower_q;
      req_entry_q <= entry_q;
    end else if (granted) begin
      req_q <= 1'b0;
    end
  end

  for (genvar tower = 0; tower < LANE_TOWERS; tower++) begin : g_req
    assign lane_rin_rd_req[tower] = req_q && req_tower_q == LANE_TOWER_W'(tower);
  end
  assign lane_rin_rd_entry = req_entry_q;

  // data two cycles after the grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch1_q       <= 1'b0;
      fetch1_tower_q <= '0;
      fetch2_q       <= 1'b0;
      fetch2_tower_q <= '0;
    end else if (build_lane_clear) begin
      fetch1_q <= 1'b0;
      fetch2_q <= 1'b0;
    end else begin
      fetch1_q       <= granted;
      fetch1_tower_q <= req_tower_q;
      fetch2_q       <= fetch1_q;
      fetch2_tower_q <= fetch1_tower_q;
    end
  end

  // entry buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else if (build_lane_clear) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (fetch2_q) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      read_ptr_q <= read_ptr_q + LANE_PTR_W'(pack_lane_pop);
      count_q <= count_q + LANE_COUNT_W'(fetch2_q) - LANE_COUNT_W'(pack_lane_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (fetch2_q) begin
      buffer_q[write_ptr_q].double_error <= rin_lane_rd_double[fetch2_tower_q];
      buffer_q[write_ptr_q].words        <= rin_lane_rd_words[fetch2_tower_q];
    end
  end

  assign lane_pack_count = count_q;
  assign lane_pack_entry[0] = buffer_q[read_ptr_q];
  assign lane_pack_entry[1] = buffer_q[read_ptr_q+1'b1];

endmodule
