module gt_ldq_writer_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       close,
    input logic       ram_writer_grant,
    input logic [1:0] count_q
);

  // two pairs wait at most, so a pair that closes always finds an entry
  waiting_limit_a :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= 2'd2)
  else $error("more than two pairs waiting");

  waiting_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      close && count_q == 2'd2 |-> ram_writer_grant)
  else $error("pair closed with two pairs waiting and no write");

  grant_waiting_a :
  assert property (@(posedge clk) disable iff (!rst_n) ram_writer_grant |-> count_q != '0)
  else $error("write without a waiting pair");

endmodule

bind gt_ldq_writer gt_ldq_writer_chk u_gt_ldq_writer_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .close           (close),
    .ram_writer_grant(ram_writer_grant),
    .count_q         (count_q)
);
