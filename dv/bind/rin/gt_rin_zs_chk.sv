module gt_rin_zs_chk
  import gt_pkg::*;
  import gt_rin_pkg::*;
// verilator lint_off UNUSEDSIGNAL
// a checker reads only the fields that it checks
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   tcd_resync,
    input logic                                   parse_token_valid_s1,
    input gt_rin_token_t                          parse_token_s1,
    input logic             [    LINK_WORD_W-1:0] parse_word_s1,
    input logic                                   enter_s1,
    input logic             [ BUFFER_INDEX_W-1:0] fill_entry_q,
    input logic             [DECISION_STAGES-1:0] decision_valid_q,
    input gt_rin_decision_t [DECISION_STAGES-1:0] decision_q,
    input logic                                   zs_write_valid,
    input gt_rin_write_t                          zs_write
);
  // verilator lint_on UNUSEDSIGNAL

  localparam logic [PAIR_W-1:0] LastPair = PAIR_W'(PAIRS_PER_CHANNEL - 1);

  // the first edge can come at time zero, before the inputs are driven
  bit started_q;
  always_ff @(posedge clk) started_q <= 1'b1;

  logic data_s1;
  logic last_data_s1;
  assign data_s1 = parse_token_valid_s1 && parse_token_s1.kind == TOKEN_DATA;
  assign last_data_s1 = data_s1 && parse_token_s1.pair == LastPair;

  // samples of each complete channel as they arrived, aged beside the pipeline
  logic [PAIRS_PER_CHANNEL-1:0][LINK_WORD_W-1:0] arrived_q;
  logic [PAIRS_PER_CHANNEL-1:0][LINK_WORD_W-1:0] complete;
  logic [DECISION_STAGES-1:0][PAIRS_PER_CHANNEL-1:0][LINK_WORD_W-1:0] aged_q;
  logic [DECISION_STAGES-1:0][CHANNEL_W-1:0] aged_channel_q;

  always_comb begin
    complete = arrived_q;
    complete[LastPair] = parse_word_s1;
  end

  always_ff @(posedge clk) begin
    if (data_s1) begin
      arrived_q[parse_token_s1.pair] <= parse_word_s1;
    end
    aged_q[0] <= complete;
    aged_channel_q[0] <= parse_token_s1.channel;
    for (int stage = 1; stage < DECISION_STAGES; stage++) begin
      aged_q[stage] <= aged_q[stage-1];
      aged_channel_q[stage] <= aged_channel_q[stage-1];
    end
  end

  // the channel buffer keeps an entry until its decision retires
  logic [BUFFER_ENTRIES-1:0] entry_busy;
  always_comb begin
    entry_busy = '0;
    for (int stage = 0; stage < RETIRE_STAGE; stage++) begin
      if (decision_valid_q[stage]) begin
        entry_busy[decision_q[stage].entry] = 1'b1;
      end
    end
  end

  buffer_entry_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && data_s1 |-> !entry_busy[fill_entry_q])
  else $error("channel buffer entry overwritten before its decision retired");

  entry_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q |-> fill_entry_q < BUFFER_INDEX_W'(BUFFER_ENTRIES))
  else $error("channel buffer index out of range");

  // a decision enters only on the last pair of a channel and retires at a fixed depth
  enter_last_pair_a :
  assert property (@(posedge clk) disable iff (!rst_n) enter_s1 |-> last_data_s1)
  else $error("decision entered without a complete channel");

  retire_depth_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && decision_valid_q[RETIRE_STAGE] |-> $past(
      enter_s1, DECISION_STAGES
  ))
  else $error("decision retired at another depth than the pipeline's");

  write_samples_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      zs_write_valid |-> zs_write.entry.samples == aged_q[RETIRE_STAGE] &&
      zs_write.entry.channel == aged_channel_q[RETIRE_STAGE])
  else $error("derandomizer entry differs from the samples its channel arrived with");

  write_spacing_a :
  assert property (@(posedge clk) disable iff (!rst_n) zs_write_valid |=> !zs_write_valid [* 2])
  else $error("derandomizer written twice within three cycles");

  write_retires_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      zs_write_valid |-> decision_valid_q[RETIRE_STAGE])
  else $error("derandomizer write without a retiring decision");

  decision_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> !$isunknown(
      {decision_valid_q, enter_s1, fill_entry_q}
  ));

  no_retire_after_resync_a :
  assert property (@(posedge clk) disable iff (!rst_n) tcd_resync |=> decision_valid_q == '0)
  else $error("decision kept across a resync");

endmodule

bind gt_rin_zs gt_rin_zs_chk u_gt_rin_zs_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .tcd_resync          (tcd_resync),
    .parse_token_valid_s1(parse_token_valid_s1),
    .parse_token_s1      (parse_token_s1),
    .parse_word_s1       (parse_word_s1),
    .enter_s1            (enter_s1),
    .fill_entry_q        (fill_entry_q),
    .decision_valid_q    (decision_valid_q),
    .decision_q          (decision_q),
    .zs_write_valid      (zs_write_valid),
    .zs_write            (zs_write)
);
