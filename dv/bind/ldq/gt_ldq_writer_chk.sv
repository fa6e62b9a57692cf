module gt_ldq_writer_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       close,
    input logic       ram_writer_grant,
    input logic [1:0] count_q,
    input logic       push_sel_q,
    input logic       pop_sel_q
);

  // Cycles each waiting pair has waited. A pair closed in the tap stage, the
  // cycle after its last beat was transferred, is written within the next
  // three cycles.
  logic [1:0] age_q[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q[0] <= '0;
      age_q[1] <= '0;
    end else begin
      for (int entry = 0; entry < 2; entry++) begin
        if (close && push_sel_q == 1'(entry)) begin
          age_q[entry] <= '0;
        end else if (age_q[entry] != '1) begin
          age_q[entry] <= age_q[entry] + 1'b1;
        end
      end
    end
  end

  write_latency_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_q != '0 && age_q[pop_sel_q] == 2'd2 |-> ram_writer_grant)
  else $error("pair not written within three cycles of its close");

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
    .count_q         (count_q),
    .push_sel_q      (push_sel_q),
    .pop_sel_q       (pop_sel_q)
);
