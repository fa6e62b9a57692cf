module gt_evb_out_stream
  import gt_pkg::*;
  import gt_evb_out_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              tcd_resync,
    // beats in fragment order
    input  logic                              seq_stream_valid,
    input  gt_evb_out_beat_t                  seq_stream_beat,
    output logic                              stream_seq_ready,
    // pops, in the first cycle a header or trailer is presented
    output logic                              stream_desc_pop,
    output logic                              stream_decision_pop,
    // event output
    output logic             [    BEAT_W-1:0] m_axis_tdata,
    output logic             [BEAT_BYTES-1:0] m_axis_tkeep,
    output logic                              m_axis_tlast,
    output logic                              m_axis_tvalid,
    input  logic                              m_axis_tready
);

  // presented beat and skid entry
  gt_evb_out_beat_t present_q;
  logic present_valid_q;
  logic present_fresh_q;
  gt_evb_out_beat_t skid_q;
  logic skid_valid_q;

  // fragment in transmission
  logic frag_open_q;
  logic truncate_q;
  logic [WORD_W-1:0] crc_q;
  logic [FRAG_LEN_W-1:0] count_q;

  logic desc_pop_q;
  logic decision_pop_q;

  logic present_free;
  logic truncate_now;
  logic [WORD_W-1:0] crc_seed;
  logic [WORD_W-1:0] crc_step;
  logic [WORD_W-1:0] crc_step_final;
  logic [FRAG_LEN_W-1:0] count_step;
  logic [WORD_W-1:0] crc_sent;
  logic [FRAG_LEN_W-1:0] count_sent;
  logic accumulate;

  gt_evb_out_beat_t load_source;
  gt_evb_out_beat_t present_next;
  logic present_load;
  logic skid_load;
  logic skid_drain;
  logic trailer_truncated;
  gt_evb_out_trailer_t trailer;

  logic unused_bits;

  assign present_free = !present_valid_q || m_axis_tready;
  assign truncate_now = frag_open_q && (truncate_q || tcd_resync);
  assign stream_seq_ready = !skid_valid_q && !truncate_q && !tcd_resync;

  // crc and length of the beats presented so far
  assign crc_seed = (present_q.kind == BEAT_HEADER) ? '1 : crc_q;

  gt_crc32_w128 u_crc (
      .crc_in   (crc_seed),
      .data     (present_q.data),
      .crc_out  (crc_step),
      .crc_final(crc_step_final)
  );

  assign unused_bits = ^{crc_step_final, present_q.decision_pop};
  assign count_step = (present_q.kind == BEAT_HEADER) ? FRAG_LEN_W'(1) : count_q + 1'b1;
  assign accumulate = present_fresh_q && (present_q.kind != BEAT_TRAILER);

  // A beat is accumulated in its first cycle on the port. A trailer loaded
  // in that same cycle takes the updated values.
  assign crc_sent = accumulate ? crc_step : crc_q;
  assign count_sent = accumulate ? count_step : count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q   <= '1;
      count_q <= '0;
    end else if (accumulate) begin
      crc_q   <= crc_step;
      count_q <= count_step;
    end
  end

  // beat selection, a truncating trailer first
  always_comb begin
    load_source  = seq_stream_beat;
    present_load = 1'b0;
    skid_load    = 1'b0;
    skid_drain   = 1'b0;
    trailer_truncated = 1'b0;
    if (truncate_now) begin
      load_source       = '0;
      load_source.kind  = BEAT_TRAILER;
      present_load      = present_free;
      trailer_truncated = 1'b1;
    end else if (tcd_resync) begin
      present_load = 1'b0;
    end else if (skid_valid_q) begin
      load_source  = skid_q;
      present_load = present_free;
      skid_drain   = present_free;
    end else if (seq_stream_valid) begin
      present_load = present_free;
      skid_load    = !present_free;
    end
  end

  always_comb begin
    trailer           = '0;
    trailer.crc       = ~crc_sent;
    trailer.marker    = FRAG_TRAILER_MARKER;
    trailer.length    = count_sent + 1'b1;
    trailer.truncated = trailer_truncated;
  end

  always_comb begin
    present_next = load_source;
    if (load_source.kind == BEAT_TRAILER) begin
      present_next.data = trailer;
    end
  end

  always_ff @(posedge clk) begin
    if (present_load) begin
      present_q <= present_next;
    end
  end

  always_ff @(posedge clk) begin
    if (skid_load) begin
      skid_q <= seq_stream_beat;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      present_valid_q <= 1'b0;
      present_fresh_q <= 1'b0;
      skid_valid_q    <= 1'b0;
    end else begin
      if (present_load || present_free) begin
        present_valid_q <= present_load;
      end
      present_fresh_q <= present_load;
      if (tcd_resync || skid_load || skid_drain) begin
        skid_valid_q <= skid_load && !tcd_resync;
      end
    end
  end

  // fragment state and truncation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frag_open_q <= 1'b0;
      truncate_q  <= 1'b0;
    end else begin
      if (present_load && (present_next.kind != BEAT_BODY)) begin
        frag_open_q <= present_next.kind == BEAT_HEADER;
      end
      if (truncate_now) begin
        truncate_q <= !present_load;
      end
    end
  end

  // pops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_pop_q     <= 1'b0;
      decision_pop_q <= 1'b0;
    end else begin
      desc_pop_q     <= present_load && (present_next.kind == BEAT_HEADER);
      decision_pop_q <= present_load && present_next.decision_pop;
    end
  end

  assign stream_desc_pop = desc_pop_q;
  // the builders clear their queues on resync, so a pop in that cycle is dropped
  assign stream_decision_pop = decision_pop_q && !tcd_resync;

  // event output
  assign m_axis_tvalid = present_valid_q;
  assign m_axis_tdata = present_q.data;
  assign m_axis_tlast = present_valid_q && (present_q.kind == BEAT_TRAILER);
  assign m_axis_tkeep = '1;

endmodule
