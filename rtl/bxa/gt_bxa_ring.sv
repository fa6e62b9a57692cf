module gt_bxa_ring
  import gt_pkg::*;
  import gt_bxa_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        capture,
    input  gt_link_rec_t [  NUM_LINKS-1:0]              lrx_bxa_rec,
    // crossing tag of a capture, one cycle after it
    input  logic         [    BUNCH_W-1:0]              timing_bunch,
    input  logic         [     XING_W-1:0]              timing_xing,
    input  logic         [ORBIT_LEN_W-1:0]              orbit_len,
    input  logic         [    BUNCH_W-1:0]              bx_offset,
    input  logic         [  NUM_LINKS-1:0][DELAY_W-1:0] csr_delay,
    output gt_aligned_t                                 bxa_tpg_aligned,
    output logic                                        bxa_tpg_valid,
    output logic         [  NUM_LINKS-1:0]              bxa_csr_mismatch
);

  gt_bxa_entry_t [  NUM_LINKS-1:0][RING_DEPTH-1:0] ring_q;
  logic          [ RingIndexW-1:0]                 write_index_q;
  logic          [  RingFillW-1:0]                 fill_q;
  logic                                            read_q;
  logic          [  NUM_LINKS-1:0][   DELAY_W-1:0] delay_q;
  gt_aligned_t                                     aligned_q;
  logic                                            valid_q;
  logic          [  NUM_LINKS-1:0]                 mismatch_q;
  logic          [    BUNCH_W-1:0]                 offset_q;
  logic          [ORBIT_LEN_W-1:0]                 wrap_q;

  logic          [      BUNCH_W:0]                 bunch_diff;
  logic          [    BUNCH_W-1:0]                 bunch_wrapped;
  logic          [    BUNCH_W-1:0]                 aligned_bunch;
  logic                                            bc0_tag;
  logic          [  NUM_LINKS-1:0][RingIndexW-1:0] index_held;
  logic          [  NUM_LINKS-1:0][RingIndexW-1:0] index_applied;
  logic          [  NUM_LINKS-1:0]                 present_held;
  logic          [  NUM_LINKS-1:0]                 present_applied;
  logic          [  NUM_LINKS-1:0][RingIndexW-1:0] index;
  logic          [  NUM_LINKS-1:0]                 present;
  gt_bxa_entry_t [  NUM_LINKS-1:0]                 entry;
  logic          [  NUM_LINKS-1:0]                 mismatch;
  gt_aligned_t                                     aligned;

  // ring write at the capture
  always_ff @(posedge clk) begin
    if (capture) begin
      for (int link = 0; link < NUM_LINKS; link++) begin
        ring_q[link][write_index_q].bad    <= lrx_bxa_rec[link].error || lrx_bxa_rec[link].unlocked;
        ring_q[link][write_index_q].bunch  <= lrx_bxa_rec[link].bunch;
        ring_q[link][write_index_q].strips <= lrx_bxa_rec[link].strips;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index_q <= '0;
      fill_q        <= '0;
      read_q        <= 1'b0;
    end else begin
      read_q <= capture;
      if (capture) begin
        write_index_q <= write_index_q + 1'b1;
      end
      if (capture && (fill_q != RingFillW'(RING_DEPTH))) begin
        fill_q <= fill_q + 1'b1;
      end
    end
  end

  // Offset and orbit length of the capture cycle, like the bunch count that
  // arrives one cycle later. The wrapped count is prepared here, so a single
  // adder stands between the bunch count and the mismatch compare.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_q <= '0;
      wrap_q   <= '0;
    end else begin
      offset_q <= bx_offset;
      wrap_q   <= orbit_len - ORBIT_LEN_W'(bx_offset);
    end
  end

  // Aligned bunch count, one cycle after the capture. The offset is below the
  // orbit length, so the BC0 tag is the plain compare.
  assign bunch_diff    = {1'b0, timing_bunch} - {1'b0, offset_q};
  assign bunch_wrapped = BUNCH_W'(ORBIT_LEN_W'(timing_bunch) + wrap_q);
  assign aligned_bunch = bunch_diff[BUNCH_W] ? bunch_wrapped : bunch_diff[BUNCH_W-1:0];
  assign bc0_tag       = timing_bunch == offset_q;

  // Delays swap on the crossing with the BC0 tag. Both read positions are
  // formed ahead of the tag compare to keep it off the ring select.
  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      index_held[link]      = write_index_q - RingIndexW'(1) - delay_q[link];
      index_applied[link]   = write_index_q - RingIndexW'(1) - csr_delay[link];
      present_held[link]    = RingFillW'(delay_q[link]) < fill_q;
      present_applied[link] = RingFillW'(csr_delay[link]) < fill_q;
      index[link]           = bc0_tag ? index_applied[link] : index_held[link];
      present[link]         = bc0_tag ? present_applied[link] : present_held[link];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_q <= '0;
    end else if (read_q && bc0_tag) begin
      delay_q <= csr_delay;
    end
  end

  // ring read, newest entry at delay 0
  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      entry[link] = UnlockedEntry;
      if (present[link]) begin
        entry[link] = ring_q[link][index[link]];
      end
      mismatch[link] = !entry[link].bad && (entry[link].bunch != aligned_bunch);
    end
  end

  always_comb begin
    aligned         = '0;
    aligned.bc0_tag = bc0_tag;
    aligned.bunch   = aligned_bunch;
    aligned.xing    = timing_xing;
    for (int link = 0; link < NUM_LINKS; link++) begin
      aligned.link_flag[link] = entry[link].bad || mismatch[link];
      aligned.strips[link]    = entry[link].strips;
    end
  end

  always_ff @(posedge clk) begin
    if (read_q) begin
      aligned_q <= aligned;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q    <= 1'b0;
      mismatch_q <= '0;
    end else begin
      valid_q    <= read_q;
      mismatch_q <= read_q ? mismatch : '0;
    end
  end

  assign bxa_tpg_aligned  = aligned_q;
  assign bxa_tpg_valid    = valid_q;
  assign bxa_csr_mismatch = mismatch_q;

endmodule
