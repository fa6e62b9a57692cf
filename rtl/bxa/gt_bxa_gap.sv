module gt_bxa_gap
  import gt_pkg::*;
  import gt_bxa_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            hist_gap_start,
    input  gt_bxa_step_t                                    hist_gap_step,
    input  logic                                            hist_gap_valid,
    input  logic                                            hist_gap_end,
    input  logic            [             7:0]              gap_len,
    input  logic            [HIST_COUNT_W-1:0]              near_empty,
    input  logic                                            auto_align,
    input  logic            [   NUM_LINKS-1:0][DELAY_W-1:0] csr_delay,
    input  logic                                            csr_bxa_hist_start,
    input  logic                                            capture,
    input  logic                                            csr_bxa_apply,
    input  logic            [     BUNCH_W-1:0]              bx_offset,
    input  logic                                            hist_busy,
    output gt_hist_status_t                                 bxa_csr_hist_status,
    output logic                                            bxa_csr_delay_write,
    output logic                                            bxa_csr_delay_apply,
    output logic            [   NUM_LINKS-1:0][DELAY_W-1:0] bxa_csr_delay
);

  localparam int unsigned RunW = 8;
  localparam logic [RunW-1:0] RunMax = '1;
  localparam logic [HIST_INDEX_W-1:0] DelayMax = HIST_INDEX_W'(RING_DEPTH - 1);

  // streaming detectors
  logic [   NUM_LINKS-1:0][        RunW-1:0] run_q;
  logic [   NUM_LINKS-1:0]                   found_q;
  logic [   NUM_LINKS-1:0][HIST_INDEX_W-1:0] phase_q;
  logic [HIST_INDEX_W-1:0]                   latest_q;
  logic                                      finish_q;

  // results of the last run
  logic                                      done_q;
  logic                                      applied_q;
  logic                                      apply_pending_q;
  logic                                      apply_seen_q;
  logic                                      delay_apply_q;
  logic [   NUM_LINKS-1:0]                   no_gap_q;
  logic [   NUM_LINKS-1:0]                   out_of_range_q;
  logic [   NUM_LINKS-1:0][HIST_INDEX_W-1:0] result_phase_q;
  logic                                      delay_write_q;
  logic [   NUM_LINKS-1:0][     DELAY_W-1:0] delay_q;

  logic                                      finish;
  logic                                      late;
  logic [   NUM_LINKS-1:0]                   near;
  logic [   NUM_LINKS-1:0]                   gap_end;
  logic [   NUM_LINKS-1:0][HIST_INDEX_W-1:0] shift;
  logic [   NUM_LINKS-1:0]                   out_of_range;
  logic [   NUM_LINKS-1:0][     DELAY_W-1:0] delay;

  // positions of earlier passes clear the detectors, so they start the last
  // pass empty
  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      near[link]    = hist_gap_step.counts[link] <= near_empty;
      gap_end[link] = !near[link] && !found_q[link] && (run_q[link] >= gap_len);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q    <= '0;
      found_q  <= '0;
      phase_q  <= '0;
      latest_q <= '0;
    end else if (hist_gap_start || (hist_gap_valid && !hist_gap_step.last_pass)) begin
      run_q    <= '0;
      found_q  <= '0;
      phase_q  <= '0;
      latest_q <= '0;
    end else if (hist_gap_valid) begin
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (near[link]) begin
          run_q[link] <= (run_q[link] == RunMax) ? RunMax : run_q[link] + 1'b1;
        end else begin
          run_q[link] <= '0;
        end
        if (gap_end[link]) begin
          found_q[link] <= 1'b1;
          phase_q[link] <= hist_gap_step.index;
        end
      end
      if ((|gap_end) && (hist_gap_step.index > latest_q)) begin
        latest_q <= hist_gap_step.index;
      end
    end
  end

  // auto-align against the latest phase
  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      shift[link]        = latest_q - phase_q[link];
      out_of_range[link] = auto_align && found_q[link] && (shift[link] > DelayMax);
      delay[link]        = csr_delay[link];
      if (auto_align && found_q[link] && !out_of_range[link]) begin
        delay[link] = shift[link][DELAY_W-1:0];
      end
    end
  end

  // Applies since the capture that ends the run. Its delays are staged eight
  // cycles after that capture, so an apply in between has missed them and
  // they are applied with the write instead. The strobe comes a cycle after
  // the apply, so the one seen in the capture cycle is the apply just before
  // a capture in phase 1, which the ports place after that capture. With a
  // bunch offset of 0 that capture is the BC0-tagged crossing and has read
  // the old delays, so its apply is not counted and the delays wait in
  // staging for the next BC0.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_seen_q <= 1'b0;
    end else if (capture) begin
      apply_seen_q <= csr_bxa_apply && (bx_offset != '0);
    end else if (csr_bxa_apply) begin
      apply_seen_q <= 1'b1;
    end
  end

  // a command in the cycle of the last step abandons the run as well
  assign finish = finish_q && !csr_bxa_hist_start;
  assign late   = finish && auto_align && (apply_seen_q || csr_bxa_apply);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finish_q      <= 1'b0;
      delay_write_q <= 1'b0;
      delay_apply_q <= 1'b0;
    end else begin
      finish_q      <= hist_gap_end && !hist_gap_start && !csr_bxa_hist_start;
      delay_write_q <= finish && auto_align;
      delay_apply_q <= late;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      no_gap_q       <= '0;
      out_of_range_q <= '0;
      result_phase_q <= '0;
    end else if (finish) begin
      no_gap_q       <= ~found_q;
      out_of_range_q <= out_of_range;
      result_phase_q <= phase_q;
    end
  end

  always_ff @(posedge clk) begin
    if (finish) begin
      delay_q <= delay;
    end
  end

  // run state for software
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q          <= 1'b0;
      applied_q       <= 1'b0;
      apply_pending_q <= 1'b0;
    end else begin
      if (csr_bxa_hist_start) begin
        done_q <= 1'b0;
      end else if (finish) begin
        done_q <= 1'b1;
      end
      if (csr_bxa_hist_start) begin
        applied_q       <= 1'b0;
        apply_pending_q <= 1'b0;
      end else if (late) begin
        applied_q <= 1'b1;
      end else if (delay_write_q && !delay_apply_q && csr_bxa_apply) begin
        applied_q <= 1'b1;
      end else if (delay_write_q && !delay_apply_q) begin
        apply_pending_q <= 1'b1;
      end else if (apply_pending_q && csr_bxa_apply) begin
        applied_q       <= 1'b1;
        apply_pending_q <= 1'b0;
      end
    end
  end

  always_comb begin
    bxa_csr_hist_status              = '0;
    bxa_csr_hist_status.busy         = hist_busy || finish_q;
    bxa_csr_hist_status.done         = done_q;
    bxa_csr_hist_status.applied      = applied_q;
    bxa_csr_hist_status.no_gap       = no_gap_q;
    bxa_csr_hist_status.out_of_range = out_of_range_q;
    bxa_csr_hist_status.phase        = result_phase_q;
  end

  assign bxa_csr_delay_write = delay_write_q;
  assign bxa_csr_delay_apply = delay_apply_q;
  assign bxa_csr_delay       = delay_q;

endmodule
