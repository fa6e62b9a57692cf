module gt_l1b_lbuf_chk
  import gt_pkg::*;
  import gt_l1b_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic          [       PHASE_W-1:0] phase,
    input logic                               read_now,
    input logic                               prim_write,
    input logic                               flag_write,
    input logic                               cand_write,
    input logic                               prims_have,
    input logic                               sums_have,
    input logic                               flag_have,
    input logic                               cand_have,
    input logic                               met_have,
    input logic                               tpg_valid,
    input logic          [        XING_W-1:0] tpg_xing,
    input logic                               tet_valid,
    input logic          [        XING_W-1:0] tet_xing,
    input logic                               srp_valid,
    input logic          [        XING_W-1:0] srp_xing,
    input logic                               clu_valid,
    input logic          [        XING_W-1:0] clu_xing,
    input logic                               met_valid,
    input logic          [        XING_W-1:0] met_xing,
    input logic          [        XING_W-1:0] read_tag,
    input logic          [    LB_INDEX_W-1:0] flag_index,
    input logic          [    LB_INDEX_W-1:0] cand_index,
    input logic                               lookup_new,
    input logic                               lookup_cand_bad,
    input logic          [  CAND_COUNT_W-1:0] lookup_cand_count,
    input gt_candidate_t [MAX_CANDIDATES-1:0] lookup_cand,
    input gt_met_sums_t                       lookup_met
);

  // the first edge can come at time zero, before the inputs are driven
  bit started_q;
  always_ff @(posedge clk) started_q <= 1'b1;

  logic [XING_W-1:0] tpg_xing_q;
  logic [XING_W-1:0] tet_xing_q;

  always_ff @(posedge clk) begin
    if (tpg_valid) tpg_xing_q <= tpg_xing;
    if (tet_valid) tet_xing_q <= tet_xing;
  end

  // design review row 10: one access per macro and cycle
  prim_macro_one_access_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> !(read_now && prim_write))
  else $error("primitive-part macros asked for a read and a write in one cycle");

  flag_macro_one_access_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> !(read_now && flag_write))
  else $error("flag-part macros asked for a read and a write in one cycle");

  cand_macro_one_access_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> !(read_now && cand_write))
  else $error("candidate-part macros asked for a read and a write in one cycle");

  read_phase_a :
  assert property (@(posedge clk) disable iff (!rst_n) read_now |-> phase == READ_PHASE)
  else $error("latency-buffer read outside its phase");

  write_phase_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      prim_write || flag_write || cand_write |-> !read_now)
  else $error("latency-buffer write in the read phase");

  // a staged part is written before the next one of its kind arrives
  prims_not_overwritten_a :
  assert property (@(posedge clk) disable iff (!rst_n) tpg_valid |-> !prims_have || prim_write)
  else $error("primitive words overwritten before their write");

  sums_not_overwritten_a :
  assert property (@(posedge clk) disable iff (!rst_n) tet_valid |-> !sums_have || prim_write)
  else $error("sums overwritten before their write");

  flag_not_overwritten_a :
  assert property (@(posedge clk) disable iff (!rst_n) srp_valid |-> !flag_have || flag_write)
  else $error("flag part overwritten before its write");

  cand_not_overwritten_a :
  assert property (@(posedge clk) disable iff (!rst_n) clu_valid |-> !cand_have || cand_write)
  else $error("candidate part overwritten before its write");

  met_not_overwritten_a :
  assert property (@(posedge clk) disable iff (!rst_n) met_valid |-> !met_have || cand_write)
  else $error("transverse-energy sums overwritten before their write");

  prim_sums_same_xing_a :
  assert property (@(posedge clk) disable iff (!rst_n) prim_write |-> tpg_xing_q == tet_xing_q)
  else $error("primitives and sums of different crossings in one row");

  // The flag part is the last part of a crossing that the smallest legal
  // latency waits for, so a read that finds a crossing's flag part written
  // in its row must find its candidate part written in its row too.
  logic [XING_W-1:0] srp_xing_q;
  logic [XING_W-1:0] clu_xing_q;
  logic [XING_W-1:0] flag_row_xing_q[LB_DEPTH];
  logic [XING_W-1:0] cand_row_xing_q[LB_DEPTH];
  logic [LB_DEPTH-1:0] flag_row_written_q;
  logic [LB_DEPTH-1:0] cand_row_written_q;
  logic [LB_INDEX_W-1:0] read_row;
  logic flag_readable;
  logic cand_readable;

  always_ff @(posedge clk) begin
    if (srp_valid) srp_xing_q <= srp_xing;
    if (clu_valid) clu_xing_q <= clu_xing;
    if (flag_write) flag_row_xing_q[flag_index] <= srp_xing_q;
    if (cand_write) cand_row_xing_q[cand_index] <= clu_xing_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_row_written_q <= '0;
      cand_row_written_q <= '0;
    end else begin
      if (flag_write) flag_row_written_q[flag_index] <= 1'b1;
      if (cand_write) cand_row_written_q[cand_index] <= 1'b1;
    end
  end

  assign read_row = read_tag[LB_INDEX_W-1:0];
  assign flag_readable = flag_row_written_q[read_row] && flag_row_xing_q[read_row] == read_tag;
  assign cand_readable = cand_row_written_q[read_row] && cand_row_xing_q[read_row] == read_tag;

  // The candidate part is written once both the candidates and the sums of
  // its crossing are in, in the next cycle or, on the read phase, the one after.
  logic met_seen_q;
  logic clu_seen_q;
  logic [XING_W-1:0] met_xing_q;

  always_ff @(posedge clk) begin
    if (met_valid) met_xing_q <= met_xing;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      met_seen_q <= 1'b0;
      clu_seen_q <= 1'b0;
    end else begin
      if (met_valid || cand_write) met_seen_q <= met_valid;
      if (clu_valid || cand_write) clu_seen_q <= clu_valid;
    end
  end

  cand_write_complete_a :
  assert property (@(posedge clk) disable iff (!rst_n) cand_write |-> clu_seen_q && met_seen_q)
  else $error("candidate part written before its candidates and sums were both in");

  cand_write_same_xing_a :
  assert property (@(posedge clk) disable iff (!rst_n) cand_write |-> clu_xing_q == met_xing_q)
  else
    $error(
        "candidates of crossing %0d and sums of crossing %0d in one row", clu_xing_q, met_xing_q
    );

  cand_write_due_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      clu_seen_q && met_seen_q && !cand_write |-> read_now ##1 cand_write)
  else $error("candidate part not written after its candidates and sums");

  // a bad candidate part gives zero candidates and zero sums
  lookup_cand_bad_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_new && lookup_cand_bad |->
      lookup_cand_count == '0 && lookup_cand == '0 && lookup_met == '0)
  else $error("bad candidate part with candidates or sums in its record");

  cand_before_read_a :
  assert property (@(posedge clk) disable iff (!rst_n) read_now && flag_readable |-> cand_readable)
  else $error("crossing %0d read with its flag part written and its candidate part not", read_tag);

endmodule

bind gt_l1b_lbuf gt_l1b_lbuf_chk u_gt_l1b_lbuf_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .phase            (tcd_timing.phase),
    .read_now         (read_now),
    .prim_write       (prim_write),
    .flag_write       (flag_write),
    .cand_write       (cand_write),
    .prims_have       (prims_have_q),
    .sums_have        (sums_have_q),
    .flag_have        (flag_have_q),
    .cand_have        (cand_have_q),
    .met_have         (met_have_q),
    .tpg_valid        (tpg_l1b_valid),
    .tpg_xing         (tpg_l1b_prim.tag.xing),
    .tet_valid        (tet_l1b_valid),
    .tet_xing         (tet_l1b_sums.tag.xing),
    .srp_valid        (srp_l1b_valid),
    .srp_xing         (srp_l1b_flags.tag.xing),
    .clu_valid        (clu_l1b_valid),
    .clu_xing         (clu_l1b_cand.tag.xing),
    .met_valid        (met_l1b_valid),
    .met_xing         (met_l1b_sums.tag.xing),
    .read_tag         (read_tag_q),
    .flag_index       (flag_index_q),
    .cand_index       (cand_index_q),
    .lookup_new       (lbuf_events_lookup_new),
    .lookup_cand_bad  (lbuf_events_lookup.record.cand_bad),
    .lookup_cand_count(lbuf_events_lookup.record.cand_count),
    .lookup_cand      (lbuf_events_lookup.record.cand),
    .lookup_met       (lbuf_events_lookup.record.met)
);
