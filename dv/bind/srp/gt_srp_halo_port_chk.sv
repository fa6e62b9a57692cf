module gt_srp_halo_port_chk
  import gt_pkg::*;
  import gt_srp_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       halo_port_valid,
    input logic                       lookup_port_read,
    input logic                       port_lookup_on_time,
    input logic                       in_valid_q,
    input logic [   HALO_INDEX_W-1:0] write_index,
    input logic [   HALO_INDEX_W-1:0] read_index,
    input logic [HALO_RING_DEPTH-1:0] ring_full_q,
    input logic [HALO_RING_DEPTH-1:0] ring_seen_q
);

  logic same_entry;
  assign same_entry = in_valid_q && write_index == read_index;

  // the first edge can come at time zero, before the inputs are driven
  bit started_q;
  always_ff @(posedge clk) started_q <= 1'b1;

  valid_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> !$isunknown(
      {halo_port_valid, lookup_port_read}
  ));

  index_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid_q |-> !$isunknown(write_index))
  else $error("halo write entry unknown");

  answer_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_port_read |-> !$isunknown(
      port_lookup_on_time
  ))
  else $error("halo lookup answer unknown");

  // a word used by a lookup, or seen by an earlier one, is emptied unless a
  // new word lands in the same cycle
  consumed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_port_read && (port_lookup_on_time || ring_seen_q[read_index]) && !same_entry |=>
      !ring_full_q[$past(
      read_index
  )])
  else $error("halo entry still full after its last lookup");

  kept_once_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_port_read && ring_full_q[read_index] && !port_lookup_on_time &&
      !ring_seen_q[read_index] |=> ring_full_q[$past(
      read_index
  )])
  else $error("halo word emptied by its first lookup without a match");

  write_wins_a :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid_q |=> ring_full_q[$past(
      write_index
  )] && !ring_seen_q[$past(
      write_index
  )])
  else $error("halo word lost");

endmodule

bind gt_srp_halo_port gt_srp_halo_port_chk u_gt_srp_halo_port_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .halo_port_valid    (halo_port_valid),
    .lookup_port_read   (lookup_port_read),
    .port_lookup_on_time(port_lookup_on_time),
    .in_valid_q         (in_valid_q),
    .write_index        (write_index),
    .read_index         (read_index),
    .ring_full_q        (ring_full_q),
    .ring_seen_q        (ring_seen_q)
);
