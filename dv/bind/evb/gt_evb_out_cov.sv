module gt_evb_out_cov
  import gt_pkg::*;
// verilator lint_off UNUSEDSIGNAL
// a cover module reads only the fields that its points watch
(
    input logic              clk,
    input logic              rst_n,
    input logic [BEAT_W-1:0] m_axis_tdata,
    input logic              m_axis_tlast,
    input logic              m_axis_tvalid,
    input logic              m_axis_tready
);

  localparam int unsigned TruncatedBit = 64;
  localparam int unsigned SumValueW = 24;
  localparam int unsigned CandBeat = 1 + 4 + 2;
  localparam int unsigned FirstBlockBeat = CandBeat + CAND_BLOCK_BEATS;
  localparam logic [3:0] VersionTiming = 4'd2;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic                  taken;
  logic                  header;
  logic                  trailer;
  gt_event_type_e        kind;
  gt_frag_header_t       fields;
  logic                  inside_q;
  logic                  normal_q;
  logic            [3:0] beat_q;
  logic                  timing_q;
  logic                  block_header;
  logic                  link_error;
  logic                  met_enabled;
  logic                  sum_beat;

  // header and trailer beats as taken by the sink
  assign taken   = m_axis_tvalid && m_axis_tready;
  assign header  = taken && !inside_q;
  assign trailer = taken && m_axis_tlast;
  assign fields  = gt_frag_header_t'(m_axis_tdata);
  assign kind    = fields.event_type;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inside_q <= 1'b0;
      normal_q <= 1'b0;
      timing_q <= 1'b0;
      beat_q   <= '0;
    end else if (taken) begin
      inside_q <= !m_axis_tlast;
      if (header) begin
        normal_q <= kind == EVENT_NORMAL;
        timing_q <= kind == EVENT_NORMAL && fields.version == VersionTiming;
        beat_q   <= 4'd1;
      end else if (beat_q != '1) begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  // Block headers of a normal fragment. No other word that can open a beat
  // there has 0xB0 to 0xB3 in its top byte, since samples keep bit 15 clear.
  assign block_header = taken && normal_q && !m_axis_tlast && beat_q >= 4'(FirstBlockBeat)
      && m_axis_tdata[31:26] == BLOCK_MARKER[7:2];

  // status bit 13 in a header, and beat 0 of the candidate block with a non-zero sum
  assign met_enabled = header && fields.status.met_enable;
  assign sum_beat = taken && normal_q && beat_q == 4'(CandBeat) && !m_axis_tlast
      && (m_axis_tdata[32+:SumValueW] != '0 || m_axis_tdata[64+:SumValueW] != '0);

  always_comb begin
    link_error = 1'b0;
    for (int link = 0; link < NUM_COLS; link++) begin
      if (m_axis_tdata[2*link+:2] == 2'd3) begin
        link_error = 1'b1;
      end
    end
  end

  // fragment kinds
  c_fragment_normal :
  cover property (header && kind == EVENT_NORMAL);
  c_fragment_empty :
  cover property (header && kind == EVENT_EMPTY);
  c_fragment_rejected :
  cover property (header && kind == EVENT_REJECTED);
  c_fragment_lost :
  cover property (header && kind == EVENT_LOST);
  c_fragment_flushed :
  cover property (header && kind == EVENT_FLUSHED);
  c_fragment_incomplete :
  cover property (header && kind == EVENT_NORMAL && fields.status.incomplete);
  c_fragment_truncated :
  cover property (trailer && m_axis_tdata[TruncatedBit]);
  c_fragment_held :
  cover property (m_axis_tvalid && !m_axis_tready);
  c_fragment_cand_bad :
  cover property (header && kind == EVENT_NORMAL && fields.status.cand_bad);
  c_fragment_cand_eight :
  cover property (taken && normal_q && beat_q == 4'(CandBeat) && !m_axis_tlast
                  && m_axis_tdata[31:24] == CAND_BLOCK_MARKER && m_axis_tdata[3:0] == 4'd8);

  // transverse-energy sums
  c_fragment_met_normal :
  cover property (met_enabled && kind == EVENT_NORMAL);
  c_fragment_met_empty :
  cover property (met_enabled && kind == EVENT_EMPTY);
  c_fragment_met_rejected :
  cover property (met_enabled && kind == EVENT_REJECTED);
  c_fragment_met_corrected :
  cover property (met_enabled && kind == EVENT_NORMAL && fields.status.cand_single);
  c_fragment_met_sums :
  cover property (sum_beat);

  // channel timing
  c_fragment_version_two :
  cover property (header && kind == EVENT_NORMAL && fields.version == VersionTiming);
  c_fragment_version_two_link_error :
  cover property (block_header && timing_q && link_error);
  c_fragment_version_two_truncated :
  cover property (trailer && timing_q && m_axis_tdata[TruncatedBit]);

endmodule

bind gt_evb_out gt_evb_out_cov u_gt_evb_out_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready)
);
