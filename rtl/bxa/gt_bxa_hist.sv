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

  // capture pipeline, the window start reduced modulo the orbit length one
  // quotient bit per stage
  logic                                              capture_s1_q;
  logic         [   NUM_LINKS-1:0]                   occupied_s1_q;
  logic                                              mask_enable_s1_q;
  logic         [     BUNCH_W-1:0]                   mask_start_s1_q;
  logic         [     BUNCH_W-1:0]                   mask_length_s1_q;
  logic         [     QuotientW:0]                   reduce_valid_q;
  tag_t         [     QuotientW:0]                   reduce_q;
  logic                                              valid_s9_q;
  logic         [HIST_INDEX_W-1:0]                   index_s9_q;
  logic                                              inside_s9_q;
  logic                                              before_s9_q;
  logic                                              window_end_s9_q;
  logic         [   HistPassW-1:0]                   orbit_s9_q;
  logic         [   NUM_LINKS-1:0]                   occupied_s9_q;
  logic                                              masked_s9_q;
  logic                                              update_s10_q;
  logic                                              first_s10_q;
  logic                                              last_s10_q;
  logic                                              end_s10_q;
  logic         [HIST_INDEX_W-1:0]                   index_s10_q;
  logic         [   NUM_LINKS-1:0]                   occupied_s10_q;
  logic                                              update_s11_q;
  logic                                              first_s11_q;
  logic                                              last_s11_q;
  logic                                              end_s11_q;
  logic         [HIST_INDEX_W-1:0]                   index_s11_q;
  logic         [   NUM_LINKS-1:0]                   occupied_s11_q;
  logic                                              update_s12_q;
  logic                                              end_s12_q;
  gt_bxa_step_t                                      step_s12_q;

  logic                                              run_start;
  tag_t                                              tag_s8;
  logic         [ ORBIT_LEN_W-1:0]                   window_s8;
  logic         [       BUNCH_W:0]                   index_diff;
  logic         [     BUNCH_W-1:0]                   index_wrapped;
  logic         [     BUNCH_W-1:0]                   index_s8;
  logic         [       BUNCH_W:0]                   mask_diff;
  logic         [     BUNCH_W-1:0]                   mask_wrapped;
  logic         [     BUNCH_W-1:0]                   mask_index_s8;
  logic         [   HistPassW-1:0]                   pass_s9;
  logic         [   HistPassW-1:0]                   run_orbits;
  logic                                              pass_early;
  logic                                              pass_within;
  logic                                              pass_first;
  logic                                              pass_last;
  logic                                              pass_window_end;
  logic                                              end_s9;
  logic         [   HistWordW-1:0]                   ram_rdata;
  logic                                              ram_read;
  logic         [   NUM_LINKS-1:0][HIST_COUNT_W-1:0] counts_s11;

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

  // run control, starting on the first BC0 after the command
  assign run_start = timing_bc0 && (pending_q || csr_bxa_hist_start);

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
      end else if (end_s12_q) begin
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reduce_valid_q <= '0;
    end else begin
      reduce_valid_q <= {
        capture_s1_q && (active_q || run_start),
        reduce_valid_q[QuotientW:1] & {QuotientW{!run_start}}
      };
    end
  end

  always_ff @(posedge clk) begin
    if (capture_s1_q) begin
      reduce_q[QuotientW].bunch    <= timing_bunch;
      reduce_q[QuotientW].orbit    <= timing_orbit;
      reduce_q[QuotientW].occupied <= occupied_s1_q;
      reduce_q[QuotientW].start    <= window_start;
      reduce_q[QuotientW].length   <= orbit_len;
      reduce_q[QuotientW].mask_enable <= mask_enable_s1_q;
      reduce_q[QuotientW].mask_start <= mask_start_s1_q;
      reduce_q[QuotientW].mask_length <= mask_length_s1_q;
    end
    for (int stage = 0; stage < QuotientW; stage++) begin
      if (reduce_valid_q[stage+1]) begin
        reduce_q[stage] <= reduce_q[stage+1];
        reduce_q[stage].start <= reduce_step(
            reduce_q[stage+1].start, reduce_q[stage+1].length, stage
        );
        reduce_q[stage].mask_start <= reduce_step(
            reduce_q[stage+1].mask_start, reduce_q[stage+1].length, stage
        );
      end
    end
  end

  // s8, window index
  assign tag_s8        = reduce_q[0];
  assign window_s8     = (tag_s8.length < WindowMax) ? tag_s8.length : WindowMax;
  assign index_diff    = {1'b0, tag_s8.bunch} - {1'b0, tag_s8.start};
  assign index_wrapped = BUNCH_W'(index_diff + tag_s8.length);
  assign index_s8      = index_diff[BUNCH_W] ? index_wrapped : index_diff[BUNCH_W-1:0];

  // histogram mask position, the same arithmetic as the window index
  assign mask_diff     = {1'b0, tag_s8.bunch} - {1'b0, tag_s8.mask_start};
  assign mask_wrapped  = BUNCH_W'(mask_diff + tag_s8.length);
  assign mask_index_s8 = mask_diff[BUNCH_W] ? mask_wrapped : mask_diff[BUNCH_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s9_q <= 1'b0;
    end else begin
      valid_s9_q <= reduce_valid_q[0] && !run_start;
    end
  end

  always_ff @(posedge clk) begin
    if (reduce_valid_q[0]) begin
      index_s9_q      <= index_s8[HIST_INDEX_W-1:0];
      inside_s9_q     <= ORBIT_LEN_W'(index_s8) < window_s8;
      before_s9_q     <= index_diff[BUNCH_W];
      window_end_s9_q <= ORBIT_LEN_W'(index_s8) == window_s8 - 1'b1;
      orbit_s9_q      <= tag_s8.orbit;
      occupied_s9_q   <= tag_s8.occupied;
      masked_s9_q     <= tag_s8.mask_enable && mask_index_s8 < tag_s8.mask_length;
    end
  end

  // s9, pass of the run. A pass begins at window index 0 in the orbit that
  // gives its number, so a bunch count below the window start still belongs
  // to the pass of the previous orbit.
  assign pass_s9 = orbit_s9_q - origin_q - HistPassW'(before_s9_q);
  assign run_orbits = (orbits == '0) ? HistPassW'(1) : HistPassW'(orbits);
  assign pass_early = pass_s9 == '1;
  assign pass_within = pass_s9 < run_orbits;
  assign pass_first = pass_s9 == '0;
  assign pass_last = pass_s9 == run_orbits - 1'b1;
  assign pass_window_end = !inside_s9_q || window_end_s9_q;
  assign end_s9 = valid_s9_q && active_q
      && ((pass_last && pass_window_end) || (!pass_within && !pass_early));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_s10_q <= 1'b0;
      end_s10_q    <= 1'b0;
    end else begin
      update_s10_q <= valid_s9_q && pass_within && inside_s9_q && !run_start;
      end_s10_q    <= end_s9 && !run_start;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s9_q) begin
      first_s10_q    <= pass_first;
      last_s10_q     <= pass_last;
      index_s10_q    <= index_s9_q;
      occupied_s10_q <= masked_s9_q ? '0 : occupied_s9_q;
    end
  end

  // s10 reads, s12 writes, the next capture reads eight cycles later
  assign ram_read = update_s10_q && !first_s10_q;

  gt_ram_sp #(
      .WIDTH      (HistWordW),
      .DEPTH      (HIST_ENTRIES),
      .MACRO_DEPTH(HIST_ENTRIES),
      .MACRO_WIDTH(HistWordW)
  ) u_ram (
      .clk  (clk),
      .ce   (ram_read || update_s12_q),
      .we   (update_s12_q),
      .addr (update_s12_q ? step_s12_q.index : index_s10_q),
      .wdata(step_s12_q.counts),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_s11_q <= 1'b0;
      end_s11_q    <= 1'b0;
    end else begin
      update_s11_q <= update_s10_q && !run_start;
      end_s11_q    <= end_s10_q && !run_start;
    end
  end

  always_ff @(posedge clk) begin
    if (update_s10_q) begin
      first_s11_q    <= first_s10_q;
      last_s11_q     <= last_s10_q;
      index_s11_q    <= index_s10_q;
      occupied_s11_q <= occupied_s10_q;
    end
  end

  // s11, count update, the first pass without the read
  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (first_s11_q) begin
        counts_s11[link] = HIST_COUNT_W'(occupied_s11_q[link]);
      end else begin
        counts_s11[link] = ram_rdata[link*HIST_COUNT_W+:HIST_COUNT_W];
        if (occupied_s11_q[link] && (counts_s11[link] != CountMax)) begin
          counts_s11[link] = counts_s11[link] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_s12_q <= 1'b0;
      end_s12_q    <= 1'b0;
    end else begin
      update_s12_q <= update_s11_q && !run_start;
      end_s12_q    <= end_s11_q && !run_start;
    end
  end

  always_ff @(posedge clk) begin
    if (update_s11_q) begin
      step_s12_q.last_pass <= last_s11_q;
      step_s12_q.index     <= index_s11_q;
      step_s12_q.counts    <= counts_s11;
    end
  end

  assign hist_gap_start = run_start;
  assign hist_gap_step  = step_s12_q;
  assign hist_gap_valid = update_s12_q;
  assign hist_gap_end   = end_s12_q;
  assign hist_busy      = pending_q || active_q;

endmodule
