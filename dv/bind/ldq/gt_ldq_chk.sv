module gt_ldq_chk
  import gt_pkg::*;
#(
    parameter  int unsigned BUFFER_BEATS = LDQ_BUFFER_BEATS,
    localparam int unsigned Pairs        = BUFFER_BEATS / 2,
    localparam int unsigned PairW        = $clog2(Pairs),
    localparam int unsigned BeatW        = PairW + 1
) (
    input logic                  clk,
    input logic                  rst_n,
    // tap, of whose data only the length field is read
    // verilator lint_off UNUSEDSIGNAL
    input logic [    BEAT_W-1:0] axis_ldq_tdata,
    // verilator lint_on UNUSEDSIGNAL
    input logic                  axis_ldq_tlast,
    input logic                  axis_ldq_tvalid,
    input logic                  axis_ldq_tready,
    input logic                  tap_valid_q,
    input logic                  tap_header_q,
    input logic                  tap_last_q,
    input logic [    BEAT_W-1:0] tap_data_q,
    input logic                  admit_writer_keep,
    // buffer
    input logic                  read_slot_q,
    input logic                  ram_writer_grant,
    input logic [     PairW-1:0] writer_ram_pair,
    input logic                  reader_ram_read,
    input logic [     PairW-1:0] reader_ram_pair,
    input logic                  reader_admit_release,
    // local port and status
    input logic [LDQ_WORD_W-1:0] ldq_axis_tdata,
    input logic                  ldq_axis_tlast,
    input logic                  ldq_axis_tvalid,
    input logic                  ldq_axis_tready,
    input logic [LDQ_FILL_W-1:0] ldq_csr_fill,
    input logic                  ldq_csr_copied,
    input logic                  ldq_csr_dropped
);

  localparam int unsigned FillW = LDQ_FILL_W + 1;
  localparam int unsigned WordsPerBeat = BEAT_W / LDQ_WORD_W;
  localparam int unsigned WordW = $clog2(WordsPerBeat);
  localparam int unsigned PairWordW = WordW + 1;

  // the first edge can come at time zero, before the inputs are driven
  bit started_q;
  always_ff @(posedge clk) started_q <= 1'b1;

  logic                           take;
  logic                           decide;
  logic            [FRAG_LEN_W:0] reserve_beats;
  logic                           port_take;

  // length fields of the main beat and of the tap stage
  // verilator lint_off UNUSEDSIGNAL
  gt_frag_header_t                main_header;
  gt_frag_header_t                tap_header;
  // verilator lint_on UNUSEDSIGNAL

  assign main_header = axis_ldq_tdata;
  assign tap_header = tap_data_q;

  assign take = axis_ldq_tvalid && axis_ldq_tready;
  assign decide = tap_valid_q && tap_header_q;
  assign reserve_beats = (FRAG_LEN_W + 1)'(tap_header.length) + (FRAG_LEN_W + 1)'(tap_header.length[0]);
  assign port_take = ldq_axis_tvalid && ldq_axis_tready;

  // Stream contract of the main port: every fragment has a header and a
  // trailer and is never longer than its header's length field.
  logic                  main_inside_q;
  logic [FRAG_LEN_W-1:0] main_length_q;
  logic [  FRAG_LEN_W:0] main_beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_inside_q <= 1'b0;
      main_length_q <= '0;
      main_beats_q  <= '0;
    end else if (take) begin
      main_inside_q <= !axis_ldq_tlast;
      main_beats_q  <= main_inside_q ? main_beats_q + 1'b1 : (FRAG_LEN_W + 1)'(1);
      if (!main_inside_q) begin
        main_length_q <= main_header.length;
      end
    end
  end

  main_header_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && !main_inside_q |-> !axis_ldq_tlast && main_header.length >= 2)
  else $error("main port fragment without a trailer beat after its header");

  main_length_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && main_inside_q |-> main_beats_q < (FRAG_LEN_W + 1)'(main_length_q))
  else $error("main port fragment longer than its header length");

  control_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> !$isunknown(
      {
        tap_valid_q,
        admit_writer_keep,
        ram_writer_grant,
        reader_ram_read,
        reader_admit_release,
        ldq_axis_tvalid,
        ldq_csr_fill,
        ldq_csr_copied,
        ldq_csr_dropped
      }
  ));

  // A copy holds every beat from its admitted header to its trailer, and no
  // beat outside an admitted fragment is kept.
  logic copy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_q <= 1'b0;
    end else if (tap_valid_q && (tap_header_q ? admit_writer_keep : copy_q)) begin
      copy_q <= !tap_last_q;
    end
  end

  copy_whole_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      tap_valid_q && !tap_header_q |-> admit_writer_keep == copy_q)
  else $error("beat of a copy not kept, or a beat kept outside a copy");

  keep_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) admit_writer_keep |-> tap_valid_q)
  else $error("beat kept without a transfer");

  // fill as the rules give it, in beats
  logic [    FillW-1:0] fill_q;
  logic [    FillW-1:0] fill_add;
  logic [    FillW-1:0] fill_sub;
  logic [ FRAG_LEN_W:0] copy_reserve_q;
  logic [ FRAG_LEN_W:0] copy_beats_q;
  logic [ FRAG_LEN_W:0] copy_beats_next;
  logic [ FRAG_LEN_W:0] copy_used;
  logic [    FillW-1:0] free_q;
  logic                 free_valid_q;
  logic [PairWordW-1:0] port_word_q;
  logic                 port_pair_end;
  logic                 fits;

  assign fits = (FillW + 1)'(fill_q) + (FillW + 1)'(reserve_beats) <= (FillW + 1)'(BUFFER_BEATS);
  assign copy_beats_next = tap_header_q ? (FRAG_LEN_W + 1)'(1) : copy_beats_q + 1'b1;
  assign copy_used = copy_beats_next + (FRAG_LEN_W + 1)'(copy_beats_next[0]);
  assign port_pair_end = port_take && (port_word_q == '1 || ldq_axis_tlast);
  assign fill_add = decide && admit_writer_keep ? FillW'(reserve_beats) : '0;
  assign fill_sub = (free_valid_q ? free_q : '0) + (port_pair_end ? FillW'(2) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q         <= '0;
      copy_reserve_q <= '0;
      copy_beats_q   <= '0;
      free_q         <= '0;
      free_valid_q   <= 1'b0;
      port_word_q    <= '0;
    end else begin
      fill_q       <= fill_q + fill_add - fill_sub;
      free_valid_q <= admit_writer_keep && tap_last_q;
      if (admit_writer_keep) begin
        copy_beats_q <= copy_beats_next;
        if (tap_header_q) begin
          copy_reserve_q <= reserve_beats;
        end
        if (tap_last_q) begin
          free_q <= FillW'((tap_header_q ? reserve_beats : copy_reserve_q) - copy_used);
        end
      end
      if (port_take) begin
        port_word_q <= ldq_axis_tlast ? '0 : port_word_q + 1'b1;
      end
    end
  end

  fill_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> FillW'(ldq_csr_fill) == fill_q)
  else $error("fill %0d, expected %0d", ldq_csr_fill, fill_q);

  fill_limit_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> fill_q <= FillW'(BUFFER_BEATS))
  else $error("fill above the buffer size");

  fill_floor_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q |-> (FillW + 1)'(fill_q) + (FillW + 1)'(fill_add) >= (FillW + 1)'(fill_sub))
  else $error("fill below zero");

  release_a :
  assert property (@(posedge clk) disable iff (!rst_n) reader_admit_release == port_pair_end)
  else $error("pair released away from its last word on the port");

  // admission and the counter events of the decision in the cycle before
  logic decide_q;
  logic admitted_q;
  logic fits_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_q   <= 1'b0;
      admitted_q <= 1'b0;
      fits_q     <= 1'b0;
    end else begin
      decide_q   <= decide;
      admitted_q <= admit_writer_keep;
      fits_q     <= fits;
    end
  end

  admit_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) decide && admit_writer_keep |-> fits)
  else $error("fragment admitted without room");

  copied_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q |-> ldq_csr_copied == (decide_q && admitted_q))
  else $error("copied pulse without an admitted header, or missing");

  dropped_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldq_csr_dropped |-> decide_q && !admitted_q && !fits_q && !ldq_csr_copied)
  else $error("dropped pulse for a fragment that fits or was admitted");

  // RAM discipline: pairs are written and read in order, a write never covers
  // a pair not yet released and a read never passes the pairs written
  logic [PairW:0] writes_q;
  logic [PairW:0] reads_q;
  logic [PairW:0] released_q;
  logic [PairW:0] unreleased;

  assign unreleased = writes_q - released_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_q   <= '0;
      reads_q    <= '0;
      released_q <= '0;
    end else begin
      writes_q   <= writes_q + (PairW + 1)'(ram_writer_grant);
      reads_q    <= reads_q + (PairW + 1)'(reader_ram_read);
      released_q <= released_q + (PairW + 1)'(port_pair_end);
    end
  end

  ram_one_access_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_writer_grant && reader_ram_read))
  else $error("read and write in one cycle");

  read_odd_a :
  assert property (@(posedge clk) disable iff (!rst_n) reader_ram_read |-> read_slot_q)
  else $error("read outside a read slot");

  write_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_writer_grant |-> writer_ram_pair == writes_q[PairW-1:0])
  else $error("pair written out of order");

  write_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_writer_grant |-> unreleased < (PairW + 1)'(Pairs))
  else $error("write over a pair not yet released");

  read_written_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      reader_ram_read |-> reads_q != writes_q && reader_ram_pair == reads_q[PairW-1:0])
  else $error("read of a pair not written");

  // Every beat kept is sent once, in order, word 0 first, and tlast marks
  // word 3 of a trailer. The port stream is thus exactly the admitted copies.
  logic [    BEAT_W-1:0] shadow_q     [BUFFER_BEATS];
  logic                  shadow_last_q[BUFFER_BEATS];
  logic [       BeatW:0] kept_q;
  logic [       BeatW:0] sent_q;
  logic [    BEAT_W-1:0] sent_beat;
  logic [LDQ_WORD_W-1:0] sent_word;

  assign sent_beat = shadow_q[sent_q[BeatW-1:0]];
  assign sent_word = sent_beat[LDQ_WORD_W*port_word_q[WordW-1:0]+:LDQ_WORD_W];

  always_ff @(posedge clk) begin
    if (admit_writer_keep) begin
      shadow_q[kept_q[BeatW-1:0]]      <= tap_data_q;
      shadow_last_q[kept_q[BeatW-1:0]] <= tap_last_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_q <= '0;
      sent_q <= '0;
    end else begin
      kept_q <= kept_q + (BeatW + 1)'(admit_writer_keep);
      if (port_take && (port_word_q[WordW-1:0] == '1 || ldq_axis_tlast)) begin
        sent_q <= sent_q + 1'b1;
      end
    end
  end

  port_copied_a :
  assert property (@(posedge clk) disable iff (!rst_n) port_take |-> sent_q != kept_q)
  else $error("word sent before its beat was copied");

  port_data_a :
  assert property (@(posedge clk) disable iff (!rst_n) port_take |-> ldq_axis_tdata == sent_word)
  else $error("word %0d of copied beat %0d differs", port_word_q, sent_q);

  port_last_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_take |-> ldq_axis_tlast == (port_word_q[WordW-1:0] == '1
      && shadow_last_q[sent_q[BeatW-1:0]]))
  else $error("tlast away from word 3 of a trailer");

  // local port handshake
  logic hold_q;
  logic [LDQ_WORD_W-1:0] hold_data_q;
  logic hold_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q      <= 1'b0;
      hold_data_q <= '0;
      hold_last_q <= 1'b0;
    end else begin
      hold_q      <= ldq_axis_tvalid && !ldq_axis_tready;
      hold_data_q <= ldq_axis_tdata;
      hold_last_q <= ldq_axis_tlast;
    end
  end

  port_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_q |-> ldq_axis_tvalid && ldq_axis_tdata == hold_data_q && ldq_axis_tlast == hold_last_q)
  else $error("local port word withdrawn or changed before it was taken");

  // valid low in reset and in the cycle reset is released
  logic out_of_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  port_reset_a :
  assert property (@(posedge clk) started_q && !out_of_reset_q |-> !ldq_axis_tvalid)
  else $error("local port valid in reset or in the cycle reset is released");

endmodule

bind gt_ldq gt_ldq_chk #(
    .BUFFER_BEATS(BUFFER_BEATS)
) u_gt_ldq_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .axis_ldq_tdata      (axis_ldq_tdata),
    .axis_ldq_tlast      (axis_ldq_tlast),
    .axis_ldq_tvalid     (axis_ldq_tvalid),
    .axis_ldq_tready     (axis_ldq_tready),
    .tap_valid_q         (tap_valid_q),
    .tap_header_q        (tap_header_q),
    .tap_last_q          (tap_last_q),
    .tap_data_q          (tap_data_q),
    .admit_writer_keep   (admit_writer_keep),
    .read_slot_q         (read_slot_q),
    .ram_writer_grant    (ram_writer_grant),
    .writer_ram_pair     (writer_ram_pair),
    .reader_ram_read     (reader_ram_read),
    .reader_ram_pair     (reader_ram_pair),
    .reader_admit_release(reader_admit_release),
    .ldq_axis_tdata      (ldq_axis_tdata),
    .ldq_axis_tlast      (ldq_axis_tlast),
    .ldq_axis_tvalid     (ldq_axis_tvalid),
    .ldq_axis_tready     (ldq_axis_tready),
    .ldq_csr_fill        (ldq_csr_fill),
    .ldq_csr_copied      (ldq_csr_copied),
    .ldq_csr_dropped     (ldq_csr_dropped)
);
