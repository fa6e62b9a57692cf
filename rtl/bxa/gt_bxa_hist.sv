module gt_bxa_hist
  import gt_pkg::*;
  import gt_bxa_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             capture,
    input  logic         [    NUM_LINKS-1:0] occupied,
    // crossing tag of a capture, one cycle after it
    input  logic         [      BUNCH_W-1:0] timing_bunch,
    input  logic         [    HistPassW-1:0] timing_orbit,
    input  logic                             timing_bc0,
    input  logic         [  ORBIT_LEN_W-1:0] orbit_len,
    input  logic         [HIST_ORBITS_W-1:0] orbits,
    input  logic         [      BUNCH_W-1:0] window_start,
    // captures counted as not occupied, the settings of the capture cycle
    input  logic                             mask_enable,
    input  logic         [      BUNCH_W-1:0] mask_start,
    input  logic         [      BUNCH_W-1:0] mask_length,
    input  logic                             csr_bxa_hist_start,
    // run start, and updated positions for the gap detectors
    output logic                             hist_gap_start,
    output gt_bxa_step_t                     hist_gap_step,
    output logic                             hist_gap_valid,
    output logic                             hist_gap_end,
    output logic                             hist_busy
);

  localparam int unsigned QuotientW = $clog2(ORBIT_LEN_MAX / ORBIT_LEN_MIN);
  localparam int unsigned DivisorW = ORBIT_LEN_W + QuotientW;
  localparam logic [ORBIT_LEN_W-1:0] WindowMax = ORBIT_LEN_W'(HIST_ENTRIES);
  localparam logic [HIST_COUNT_W-1:0] CountMax = '1;

  // a capture on its way to the window index
  typedef struct packed {
    logic [BUNCH_W-1:0]     bunch;
    logic [HistPassW-1:0]   orbit;
    logic [NUM_LINKS-1:0]   occupied;
    logic [BUNCH_W-1:0]     start;
    logic [ORBIT_LEN_W-1:0] length;
    logic                   mask_enable;
    logic [BUNCH_W-1:0]     mask_start;
    logic [BUNCH_W-1:0]     mask_length;
  } tag_t;

  // run control
  logic                                              pending_q;
  logic                                              active_q;
  logic         [   HistPassW-1:0]                   origin_q;

  // capture pipeline
  logic                                              capture_s1_q;
  logic         [   NUM_LINKS-1:0]                   occupied_s1_q;
  logic                                              mask_enable_s1_q;
  logic         [     BUNCH_W-1:0]                   mask_start_s1_q;
  logic         [     BUNCH_W-1:0]                   mask_length_s1_q;
  logic                                              valid_s2_q;
  tag_t                                              tag_s2_q;
  logic                                              valid_s3_q;
  logic         [HIST_INDEX_W-1:0]                   index_s3_q;
  logic                                              inside_s3_q;
  logic                                              before_s3_q;
  logic                                              window_end_s3_q;
  logic         [   HistPassW-1:0]                   orbit_s3_q;
  logic         [   NUM_LINKS-1:0]                   occupied_s3_q;
  logic                                              masked_s3_q;
  logic                                              update_s4_q;
  logic                                              first_s4_q;
  logic                                              last_s4_q;
  logic                                              end_s4_q;
  logic         [HIST_INDEX_W-1:0]                   index_s4_q;
  logic         [   NUM_LINKS-1:0]                   occupied_s4_q;
  logic                                              update_s5_q;
  logic                                              first_s5_q;
  logic                                              last_s5_q;
  logic                                              end_s5_q;
  logic         [HIST_INDEX_W-1:0]                   index_s5_q;
  logic         [   NUM_LINKS-1:0]                   occupied_s5_q;
  logic                                              update_s6_q;
  logic                                              end_s6_q;
  gt_bxa_step_t                                      step_s6_q;

  logic                                              run_start;
  logic                                              run_cut;
  logic         [     BUNCH_W-1:0]                   start_s1;
  logic         [     BUNCH_W-1:0]                   mask_start_s1;
  logic         [ ORBIT_LEN_W-1:0]                   window_s2;
  logic         [       BUNCH_W:0]                   index_diff;
  logic         [     BUNCH_W-1:0]                   index_wrapped;
  logic         [     BUNCH_W-1:0]                   index_s2;
  logic         [       BUNCH_W:0]                   mask_diff;
  logic         [     BUNCH_W-1:0]                   mask_wrapped;
  logic         [     BUNCH_W-1:0]                   mask_index_s2;
  logic         [   HistPassW-1:0]                   pass_s3;
  logic         [   HistPassW-1:0]                   run_orbits;
  logic                                              pass_early;
  logic                                              pass_within;
  logic                                              pass_first;
  logic                                              pass_last;
  logic                                              pass_window_end;
  logic                                              end_s3;
  logic         [   HistWordW-1:0]                   ram_rdata;
  logic                                              ram_read;
  logic         [   NUM_LINKS-1:0][HIST_COUNT_W-1:0] counts_s5;

  // one step of restoring division, keeping the remainder
  function automatic logic [BUNCH_W-1:0] reduce_step(logic [BUNCH_W-1:0] remainder,
                                                     logic [ORBIT_LEN_W-1:0] length, int shift);
    logic [DivisorW-1:0] divisor;
    divisor = DivisorW'(length) << shift;
    if (DivisorW'(remainder) >= divisor) begin
      return BUNCH_W'(DivisorW'(remainder) - divisor);
    end
    return remainder;
  endfunction

  // Run control, starting on the first BC0 after the command. The command
  // abandons a run in progress at once, and a new run or the command cuts the
  // captures in flight, so an abandoned pass never reaches its end.
  assign run_start = timing_bc0 && (pending_q || csr_bxa_hist_start);
  assign run_cut   = run_start || csr_bxa_hist_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      active_q  <= 1'b0;
      origin_q  <= '0;
    end else begin
      if (run_start) begin
        pending_q <= 1'b0;
      end else if (csr_bxa_hist_start) begin
        pending_q <= 1'b1;
      end
      if (run_start) begin
        active_q <= 1'b1;
        origin_q <= timing_orbit;
      end else if (csr_bxa_hist_start || end_s6_q) begin
        active_q <= 1'b0;
      end
    end
  end

  // s1, the crossing tag and the settings of this capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_s1_q <= 1'b0;
    end else begin
      capture_s1_q <= capture;
    end
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      occupied_s1_q    <= occupied;
      mask_enable_s1_q <= mask_enable;
      mask_start_s1_q  <= mask_start;
      mask_length_s1_q <= mask_length;
    end
  end

  // s2, the window and mask starts reduced modulo the orbit length
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q <= 1'b0;
    end else begin
      valid_s2_q <= capture_s1_q && (active_q || run_start);
    end
  end

  always_comb begin
    start_s1      = window_start;
    mask_start_s1 = mask_start_s1_q;
    for (int shift = QuotientW - 1; shift >= 0; shift--) begin
      start_s1      = reduce_step(start_s1, orbit_len, shift);
      mask_start_s1 = reduce_step(mask_start_s1, orbit_len, shift);
    end
  end

  always_ff @(posedge clk) begin
    if (capture_s1_q) begin
      tag_s2_q.bunch       <= timing_bunch;
      tag_s2_q.orbit       <= timing_orbit;
      tag_s2_q.occupied    <= occupied_s1_q;
      tag_s2_q.start       <= start_s1;
      tag_s2_q.length      <= orbit_len;
      tag_s2_q.mask_enable <= mask_enable_s1_q;
      tag_s2_q.mask_start  <= mask_start_s1;
      tag_s2_q.mask_length <= mask_length_s1_q;
    end
  end

  // window index
  assign window_s2     = (tag_s2_q.length < WindowMax) ? tag_s2_q.length : WindowMax;
  assign index_diff    = {1'b0, tag_s2_q.bunch} - {1'b0, tag_s2_q.start};
  assign index_wrapped = BUNCH_W'(index_diff + tag_s2_q.length);
  assign index_s2      = index_diff[BUNCH_W] ? index_wrapped : index_diff[BUNCH_W-1:0];

  // histogram mask position, the same arithmetic as the window index
  assign mask_diff     = {1'b0, tag_s2_q.bunch} - {1'b0, tag_s2_q.mask_start};
  assign mask_wrapped  = BUNCH_W'(mask_diff + tag_s2_q.length);
  assign mask_index_s2 = mask_diff[BUNCH_W] ? mask_wrapped : mask_diff[BUNCH_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3_q <= 1'b0;
    end else begin
      valid_s3_q <= valid_s2_q && !run_cut;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2_q) begin
      index_s3_q      <= index_s2[HIST_INDEX_W-1:0];
      inside_s3_q     <= ORBIT_LEN_W'(index_s2) < window_s2;
      before_s3_q     <= index_diff[BUNCH_W];
      window_end_s3_q <= ORBIT_LEN_W'(index_s2) == window_s2 - 1'b1;
      orbit_s3_q      <= tag_s2_q.orbit;
      occupied_s3_q   <= tag_s2_q.occupied;
      masked_s3_q     <= tag_s2_q.mask_enable && mask_index_s2 < tag_s2_q.mask_length;
    end
  end

  // s3, pass of the run. A pass begins at window index 0 in the orbit that
  // gives its number, so a bunch count below the window start still belongs
  // to the pass of the previous orbit.
  assign pass_s3 = orbit_s3_q - origin_q - HistPassW'(before_s3_q);
  assign run_orbits = (orbits == '0) ? HistPassW'(1) : HistPassW'(orbits);
  assign pass_early = pass_s3 == '1;
  assign pass_within = pass_s3 < run_orbits;
  assign pass_first = pass_s3 == '0;
  assign pass_last = pass_s3 == run_orbits - 1'b1;
  assign pass_window_end = !inside_s3_q || window_end_s3_q;
  assign end_s3 = valid_s3_q && active_q
      && ((pass_last && pass_window_end) || (!pass_within && !pass_early));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_s4_q <= 1'b0;
      end_s4_q    <= 1'b0;
    end else begin
      update_s4_q <= valid_s3_q && pass_within && inside_s3_q && !run_cut;
      end_s4_q    <= end_s3 && !run_cut;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3_q) begin
      first_s4_q    <= pass_first;
      last_s4_q     <= pass_last;
      index_s4_q    <= index_s3_q;
      occupied_s4_q <= masked_s3_q ? '0 : occupied_s3_q;
    end
  end

  // s4 reads, s6 writes, the next capture reads eight cycles later
  assign ram_read = update_s4_q && !first_s4_q;

  gt_ram_sp #(
      .WIDTH      (HistWordW),
      .DEPTH      (HIST_ENTRIES),
      .MACRO_DEPTH(HIST_ENTRIES),
      .MACRO_WIDTH(HistWordW)
  ) u_ram (
      .clk  (clk),
      .ce   (ram_read || update_s6_q),
      .we   (update_s6_q),
      .addr (update_s6_q ? step_s6_q.index : index_s4_q),
      .wdata(step_s6_q.counts),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_s5_q <= 1'b0;
      end_s5_q    <= 1'b0;
    end else begin
      update_s5_q <= update_s4_q && !run_cut;
      end_s5_q    <= end_s4_q && !run_cut;
    end
  end

  always_ff @(posedge clk) begin
    if (update_s4_q) begin
      first_s5_q    <= first_s4_q;
      last_s5_q     <= last_s4_q;
      index_s5_q    <= index_s4_q;
      occupied_s5_q <= occupied_s4_q;
    end
  end

  // s5, count update, the first pass without the read
  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (first_s5_q) begin
        counts_s5[link] = HIST_COUNT_W'(occupied_s5_q[link]);
      end else begin
        counts_s5[link] = ram_rdata[link*HIST_COUNT_W+:HIST_COUNT_W];
        if (occupied_s5_q[link] && (counts_s5[link] != CountMax)) begin
          counts_s5[link] = counts_s5[link] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_s6_q <= 1'b0;
      end_s6_q    <= 1'b0;
    end else begin
      update_s6_q <= update_s5_q && !run_cut;
      end_s6_q    <= end_s5_q && !run_cut;
    end
  end

  always_ff @(posedge clk) begin
    if (update_s5_q) begin
      step_s6_q.last_pass <= last_s5_q;
      step_s6_q.index     <= index_s5_q;
      step_s6_q.counts    <= counts_s5;
    end
  end

  assign hist_gap_start = run_start;
  assign hist_gap_step  = step_s6_q;
  assign hist_gap_valid = update_s6_q;
  assign hist_gap_end   = end_s6_q;
  assign hist_busy      = pending_q || active_q;

endmodule
