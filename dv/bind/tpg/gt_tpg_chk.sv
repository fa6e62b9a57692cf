module gt_tpg_chk
  import gt_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                bxa_tpg_valid,
    input gt_xing_tag_t                        tag_s0,
    input logic                                accept_s0,
    input logic         [SLOTS_PER_ENGINE-1:0] sweep_slot_s1,
    input logic                                load_map_s0,
    input logic                                load_taps_s1,
    input logic                                load_shift_s4,
    input logic                                load_tower_s6,
    input gt_tower_et_t                        tpg_et,
    input logic                                tpg_et_valid,
    input gt_prim_t                            tpg_prim,
    input logic                                tpg_prim_valid
);

  localparam int unsigned EtLatency = 14;
  localparam int unsigned PrimLatency = 19;
  localparam int unsigned TowerLoadDelay = 13;

  // the first edge can come at time zero, before the inputs are driven
  bit started_q;
  always_ff @(posedge clk) started_q <= 1'b1;

  // input history for the latency checks
  logic [PrimLatency:1] valid_delay_q;
  gt_xing_tag_t [EtLatency:1] tag_delay_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_delay_q <= '0;
    end else begin
      valid_delay_q <= {valid_delay_q[PrimLatency-1:1], bxa_tpg_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag_delay_q <= {tag_delay_q[EtLatency-1:1], tag_s0};
  end

  logic [TowerLoadDelay:1] map_load_delay_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_load_delay_q <= '0;
    end else begin
      map_load_delay_q <= {map_load_delay_q[TowerLoadDelay-1:1], load_map_s0};
    end
  end

  logic [NUM_TOWERS-1:0] et_nonzero;
  always_comb begin
    for (int t = 0; t < NUM_TOWERS; t++) begin
      et_nonzero[t] = tpg_et.et[t] != '0;
    end
  end

  // input spacing and sweep
  crossing_between_sweeps_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && bxa_tpg_valid |-> accept_s0)
  else $error("aligned crossing within 8 cycles of the previous one");

  sweep_one_hot_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> $onehot0(sweep_slot_s1));

  controls_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> !$isunknown(
      {bxa_tpg_valid, tpg_et_valid, tpg_prim_valid}
  ));

  // every stage swaps its copy for the same crossing, as it reaches the stage
  swap_follows_crossing_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_map_s0 |-> ##1 load_taps_s1 ##3 load_shift_s4 ##9 load_tower_s6);

  taps_after_map_a :
  assert property (@(posedge clk) disable iff (!rst_n) load_taps_s1 |-> map_load_delay_q[1]);

  shift_after_map_a :
  assert property (@(posedge clk) disable iff (!rst_n) load_shift_s4 |-> map_load_delay_q[4]);

  tower_after_map_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_tower_s6 |-> map_load_delay_q[TowerLoadDelay]);

  // fixed latency
  et_latency_a :
  assert property (@(posedge clk) disable iff (!rst_n) bxa_tpg_valid |-> ##EtLatency tpg_et_valid);

  et_source_a :
  assert property (@(posedge clk) disable iff (!rst_n) tpg_et_valid |->
      valid_delay_q[EtLatency] && tpg_et.tag == tag_delay_q[EtLatency]);

  prim_latency_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      bxa_tpg_valid |-> ##PrimLatency tpg_prim_valid);

  prim_source_a :
  assert property (@(posedge clk) disable iff (!rst_n) tpg_prim_valid |->
      valid_delay_q[PrimLatency]);

  // the primitive belongs to the crossing still shown on tpg_et
  prim_matches_et_a :
  assert property (@(posedge clk) disable iff (!rst_n) tpg_prim_valid |->
      tpg_prim.tag == tpg_et.tag && tpg_prim.tower_error == tpg_et.tower_error);

  // outputs hold between crossings
  et_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && $past(
      rst_n
  ) && !tpg_et_valid |-> $stable(
      tpg_et
  ));

  prim_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && $past(
      rst_n
  ) && !tpg_prim_valid |-> $stable(
      tpg_prim
  ));

  outputs_known_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && (tpg_et_valid || tpg_prim_valid) |-> !$isunknown(
      {tpg_et, tpg_prim}
  ));

  fine_grain_needs_et_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      tpg_prim_valid |-> (tpg_prim.fine_grain & ~et_nonzero) == '0);

endmodule

bind gt_tpg gt_tpg_chk u_gt_tpg_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .bxa_tpg_valid (bxa_tpg_valid),
    .tag_s0        (tag_s0),
    .accept_s0     (accept_s0),
    .sweep_slot_s1 (sweep_slot_s1),
    .load_map_s0   (load_map_s0),
    .load_taps_s1  (load_taps_s1),
    .load_shift_s4 (load_shift_s4),
    .load_tower_s6 (load_tower_s6),
    .tpg_et        (tpg_et),
    .tpg_et_valid  (tpg_et_valid),
    .tpg_prim      (tpg_prim),
    .tpg_prim_valid(tpg_prim_valid)
);
