module gt_rin_chk
  import gt_pkg::*;
  import gt_rin_pkg::*;
// verilator lint_off UNUSEDSIGNAL
// a checker reads only the fields that it checks
(
    input logic             clk,
    input logic             rst_n,
    input gt_timing_t       tcd_timing,
    input logic             rl_rin_valid,
    input gt_slot_bcast_t   l1b_rin_bcast,
    input logic             l1b_rin_bcast_valid,
    input logic             l1b_rin_timeout,
    input logic             evb_rin_release,
    input gt_close_t        rin_evb_close,
    input logic             rin_evb_close_valid,
    input logic             evb_rin_rd_req,
    input logic             rin_evb_rd_gnt,
    input logic             rin_evb_rd_valid,
    input gt_derand_entry_t rin_evb_rd_data,
    input logic             zs_write_valid,
    input gt_rin_write_t    zs_write,
    input gt_rl_events_t    rin_csr_events
);
  // verilator lint_on UNUSEDSIGNAL

  localparam int unsigned EntryLimit = CHANNELS_PER_TOWER;

  // the first edge can come at time zero, before the inputs are driven
  bit started_q;
  always_ff @(posedge clk) started_q <= 1'b1;

  logic resync;
  assign resync = tcd_timing.resync;

  // slots as this link sees them, from its own ports
  logic [NUM_SLOTS-1:0] allocated_q;
  logic [NUM_SLOTS-1:0] closed_q;
  logic [NUM_SLOTS-1:0][CHANNEL_W:0] written_q;
  logic [SLOT_W-1:0] head_q;
  logic [SLOT_W:0] count_q;
  logic [SLOT_W-1:0] write_slot;
  logic [CHANNEL_W-1:0] write_entry;

  assign write_slot  = zs_write.addr[CHANNEL_W+:SLOT_W];
  assign write_entry = zs_write.addr[CHANNEL_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q <= '0;
      closed_q    <= '0;
      written_q   <= '0;
      head_q      <= '0;
      count_q     <= '0;
    end else if (resync) begin
      allocated_q <= '0;
      closed_q    <= '0;
      head_q      <= '0;
      count_q     <= '0;
    end else begin
      if (evb_rin_release) begin
        allocated_q[head_q] <= 1'b0;
        head_q <= head_q + 1'b1;
      end
      if (l1b_rin_bcast_valid) begin
        allocated_q[l1b_rin_bcast.slot] <= 1'b1;
        closed_q[l1b_rin_bcast.slot] <= 1'b0;
        written_q[l1b_rin_bcast.slot] <= '0;
      end
      count_q <= count_q + (SLOT_W + 1)'(l1b_rin_bcast_valid) - (SLOT_W + 1)'(evb_rin_release);
      if (rin_evb_close_valid) begin
        closed_q[rin_evb_close.slot] <= 1'b1;
      end
      if (zs_write_valid) begin
        written_q[write_slot] <= written_q[write_slot] + 1'b1;
      end
    end
  end

  control_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> !$isunknown(
      {
        rl_rin_valid,
        l1b_rin_bcast_valid,
        l1b_rin_timeout,
        evb_rin_release,
        evb_rin_rd_req,
        rin_evb_close_valid,
        rin_evb_rd_gnt,
        rin_evb_rd_valid,
        zs_write_valid
      }
  ));

  // slot protocol of the neighbours
  bcast_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && l1b_rin_bcast_valid && !resync |->
      l1b_rin_bcast.slot == head_q + SLOT_W'(count_q) && count_q < (SLOT_W + 1)'(NUM_SLOTS))
  else $error("slot broadcast out of ring order or into a full ring");

  release_closed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && evb_rin_release && !resync |-> count_q != '0 && closed_q[head_q])
  else $error("release of a slot that this link has not closed");

  // closes
  close_open_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rin_evb_close_valid |-> allocated_q[rin_evb_close.slot])
  else $error("close of a slot that is not open");

  close_once_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rin_evb_close_valid |-> !closed_q[rin_evb_close.slot])
  else $error("slot closed twice");

  close_sums_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rin_evb_close_valid && rin_evb_close.status != CLOSE_OK |->
      rin_evb_close.kept_sum == '0 && rin_evb_close.forced_count == '0 &&
      rin_evb_close.other_count == '0)
  else $error("close without data carries sums");

  close_counts_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rin_evb_close_valid |->
      int'(rin_evb_close.forced_count) + int'(rin_evb_close.other_count) <= int'(EntryLimit))
  else $error("close counts more channels than a packet has");

  // late channels are counted with the normal close that publishes them
  listed_with_close_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rin_csr_events.listed != '0 |-> rin_evb_close_valid && rin_evb_close.status == CLOSE_OK)
  else $error("listed count without a normal close");

  listed_limit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rin_csr_events.listed <= CHANNEL_COUNT_W'(EntryLimit))
  else $error("more late channels listed than a packet has");

  // a close leaves from its register, so only one registered before the
  // resync can meet it, and none follows it
  no_close_after_resync_a :
  assert property (@(posedge clk) disable iff (!rst_n) resync |=> !rin_evb_close_valid)
  else $error("close in the cycle after a resync");

  close_not_counted_in_resync_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      resync |-> !rin_csr_events.missing && !rin_csr_events.timeout
      && rin_csr_events.listed == '0)
  else $error("close counted in a resync cycle");

  // derandomizer writes
  write_open_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      zs_write_valid |-> allocated_q[write_slot] && !closed_q[write_slot])
  else $error("derandomizer write into a slot that is not open");

  write_not_closing_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      zs_write_valid && rin_evb_close_valid |-> rin_evb_close.slot != write_slot)
  else $error("derandomizer write into the slot that this link closes");

  write_limit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      zs_write_valid |-> written_q[write_slot] < (CHANNEL_W + 1)'(EntryLimit))
  else $error("derandomizer slot overflow");

  write_sequence_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      zs_write_valid |-> (CHANNEL_W + 1)'(write_entry) == written_q[write_slot])
  else $error("derandomizer entry written out of order");

  write_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) zs_write_valid |-> !$isunknown(zs_write))
  else $error("derandomizer write with unknown address or data");

  // reads
  grant_request_a :
  assert property (@(posedge clk) disable iff (!rst_n) rin_evb_rd_gnt |-> evb_rin_rd_req);

  grant_not_write_a :
  assert property (@(posedge clk) disable iff (!rst_n) rin_evb_rd_gnt |-> !zs_write_valid)
  else $error("read granted in a write cycle");

  grant_when_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && evb_rin_rd_req && !zs_write_valid |-> rin_evb_rd_gnt)
  else $error("read refused in a free cycle");

  read_latency_a :
  assert property (@(posedge clk) disable iff (!rst_n) rin_evb_rd_gnt |-> ##2 rin_evb_rd_valid)
  else $error("read data not two cycles after the grant");

  read_valid_granted_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && rin_evb_rd_valid |-> $past(
      rin_evb_rd_gnt, 2
  ))
  else $error("read data without a grant");

endmodule

bind gt_rin gt_rin_chk u_gt_rin_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .tcd_timing         (tcd_timing),
    .rl_rin_valid       (rl_rin_valid),
    .l1b_rin_bcast      (l1b_rin_bcast),
    .l1b_rin_bcast_valid(l1b_rin_bcast_valid),
    .l1b_rin_timeout    (l1b_rin_timeout),
    .evb_rin_release    (evb_rin_release),
    .rin_evb_close      (rin_evb_close),
    .rin_evb_close_valid(rin_evb_close_valid),
    .evb_rin_rd_req     (evb_rin_rd_req),
    .rin_evb_rd_gnt     (rin_evb_rd_gnt),
    .rin_evb_rd_valid   (rin_evb_rd_valid),
    .rin_evb_rd_data    (rin_evb_rd_data),
    .zs_write_valid     (zs_write_valid),
    .zs_write           (zs_write),
    .rin_csr_events     (rin_csr_events)
);
