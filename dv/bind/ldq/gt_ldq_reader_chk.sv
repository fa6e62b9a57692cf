module gt_ldq_reader_chk (
    input logic clk,
    input logic rst_n,
    input logic ram_reader_slot,
    input logic reader_ram_read,
    input logic fetch_q,
    input logic next_valid_q,
    input logic current_load
);

  // A pair at the RAM output must find the next-pair register free, because
  // its read data is gone in the cycle after.
  fetch_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_q |-> !next_valid_q)
  else $error("pair fetched while the next-pair register is full");

  fetch_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_q |-> !reader_ram_read && !ram_reader_slot)
  else $error("read in the cycle after a read");

  // the current-pair register takes the RAM output only in the cycle after a read
  ram_output_used_a :
  assert property (@(posedge clk) disable iff (!rst_n) current_load && !next_valid_q |-> fetch_q)
  else $error("current pair loaded from the RAM output away from the cycle after a read");

  c_fetch_direct :
  cover property (@(posedge clk) disable iff (!rst_n) fetch_q && current_load);
  c_fetch_held :
  cover property (@(posedge clk) disable iff (!rst_n) fetch_q && !current_load);
  c_next_to_current :
  cover property (@(posedge clk) disable iff (!rst_n) next_valid_q && current_load);

endmodule

bind gt_ldq_reader gt_ldq_reader_chk u_gt_ldq_reader_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ram_reader_slot(ram_reader_slot),
    .reader_ram_read(reader_ram_read),
    .fetch_q        (fetch_q),
    .next_valid_q   (next_valid_q),
    .current_load   (current_load)
);
