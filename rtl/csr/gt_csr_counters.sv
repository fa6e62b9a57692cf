module gt_csr_counters
  import gt_pkg::*;
  import gt_regs_pkg::*;
  import gt_csr_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                ctrl_counter_clear,
    // counted events, one-cycle pulses
    input  logic           [     NUM_LINKS-1:0] lrx_csr_bad_frame,
    input  logic           [     NUM_LINKS-1:0] lrx_csr_lock_lost,
    input  logic           [     NUM_LINKS-1:0] bxa_csr_mismatch,
    input  gt_rl_events_t  [     NUM_LINKS-1:0] rin_csr_events,
    input  logic           [NUM_HALO_PORTS-1:0] srp_csr_halo_missing,
    input  gt_l1b_events_t                      l1b_csr_events,
    input  logic                                evb_csr_reject,
    input  logic           [     BLOCK_PTR_W:0] evb_csr_occupancy,
    input  logic           [  CAL_COUNTERS-1:0] cal_csr_counted,
    // register reads
    input  logic           [        ADDR_W-1:0] apb_counters_addr,
    output gt_csr_read_t                        counters_apb_read
);

  localparam int unsigned OccupancyW = BLOCK_PTR_W + 1;

  // register words of the counters, one read port each
  localparam int unsigned TlWords = 2 * NUM_LINKS;
  localparam int unsigned RlWords = 4 * NUM_LINKS;
  localparam int unsigned SingleWords = 8;
  localparam int unsigned Single = TlWords + RlWords + NUM_HALO_PORTS;
  localparam int unsigned Listed = Single + SingleWords;
  localparam int unsigned Calibration = Listed + NUM_LINKS;
  localparam int unsigned CalWords = 3;
  localparam int unsigned NumWords = Calibration + CalWords;

  logic           [     NUM_LINKS-1:0]                           bad_frame_q;
  logic           [     NUM_LINKS-1:0]                           lock_lost_q;
  logic           [     NUM_LINKS-1:0]                           mismatch_q;
  gt_rl_events_t  [     NUM_LINKS-1:0]                           rl_events_q;
  logic           [NUM_HALO_PORTS-1:0]                           halo_missing_q;
  gt_l1b_events_t                                                l1b_events_q;
  logic                                                          reject_q;
  logic           [    OccupancyW-1:0]                           occupancy_q;
  logic           [    OccupancyW-1:0]                           high_water_q;
  logic           [  CAL_COUNTERS-1:0]                           cal_event_q;

  logic           [     NUM_LINKS-1:0][COUNT_W-1:0]              bad_frames_q;
  logic           [     NUM_LINKS-1:0][COUNT_W-1:0]              lock_losses_q;
  logic           [     NUM_LINKS-1:0][COUNT_W-1:0]              mismatches_q;
  logic           [     NUM_LINKS-1:0][        7:0][COUNT_W-1:0] rl_count_q;
  logic           [     NUM_LINKS-1:0][COUNT_W-1:0]              listed_count_q;
  logic           [NUM_HALO_PORTS-1:0][COUNT_W-1:0]              halo_count_q;
  logic           [               6:0][COUNT_W-1:0]              single_count_q;
  logic           [               6:0]                           single_event;
  logic           [  CAL_COUNTERS-1:0][COUNT_W-1:0]              cal_count_q;

  logic           [      NumWords-1:0][ ADDR_W-1:0]              word_addr;
  logic           [      NumWords-1:0][ DATA_W-1:0]              word_data;
  logic           [      NumWords-1:0]                           word_hit;

  // event inputs, registered at the block edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_frame_q    <= '0;
      lock_lost_q    <= '0;
      mismatch_q     <= '0;
      rl_events_q    <= '0;
      halo_missing_q <= '0;
      l1b_events_q   <= '0;
      reject_q       <= 1'b0;
      occupancy_q    <= '0;
      cal_event_q    <= '0;
    end else begin
      bad_frame_q    <= lrx_csr_bad_frame;
      lock_lost_q    <= lrx_csr_lock_lost;
      mismatch_q     <= bxa_csr_mismatch;
      rl_events_q    <= rin_csr_events;
      halo_missing_q <= srp_csr_halo_missing;
      l1b_events_q   <= l1b_csr_events;
      reject_q       <= evb_csr_reject;
      occupancy_q    <= evb_csr_occupancy;
      cal_event_q    <= cal_csr_counted;
    end
  end

  // Every counter is 16 bits and saturates. A clear in the same cycle as an
  // event wins, and the event is not counted.
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    localparam int unsigned Tl = 2 * link;
    localparam int unsigned Rl = TlWords + 4 * link;
    localparam int unsigned ListedWord = Listed + link;

    logic [      7:0] rl_event;
    logic [COUNT_W:0] listed_sum;

    assign rl_event = {
      rl_events_q[link].derand_double,
      rl_events_q[link].derand_single,
      rl_events_q[link].stray_word,
      rl_events_q[link].header_mismatch,
      rl_events_q[link].missing,
      rl_events_q[link].timeout,
      rl_events_q[link].length,
      rl_events_q[link].crc
    };

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bad_frames_q[link] <= '0;
      end else if (ctrl_counter_clear) begin
        bad_frames_q[link] <= '0;
      end else if (bad_frame_q[link] && bad_frames_q[link] != '1) begin
        bad_frames_q[link] <= bad_frames_q[link] + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lock_losses_q[link] <= '0;
      end else if (ctrl_counter_clear) begin
        lock_losses_q[link] <= '0;
      end else if (lock_lost_q[link] && lock_losses_q[link] != '1) begin
        lock_losses_q[link] <= lock_losses_q[link] + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mismatches_q[link] <= '0;
      end else if (ctrl_counter_clear) begin
        mismatches_q[link] <= '0;
      end else if (mismatch_q[link] && mismatches_q[link] != '1) begin
        mismatches_q[link] <= mismatches_q[link] + 1'b1;
      end
    end

    for (genvar kind = 0; kind < 8; kind++) begin : g_rl
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rl_count_q[link][kind] <= '0;
        end else if (ctrl_counter_clear) begin
          rl_count_q[link][kind] <= '0;
        end else if (rl_event[kind] && rl_count_q[link][kind] != '1) begin
          rl_count_q[link][kind] <= rl_count_q[link][kind] + 1'b1;
        end
      end
    end

    // late channels, added and held at the top value
    assign listed_sum = {1'b0, listed_count_q[link]} + (COUNT_W + 1)'(rl_events_q[link].listed);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        listed_count_q[link] <= '0;
      end else if (ctrl_counter_clear) begin
        listed_count_q[link] <= '0;
      end else if (rl_events_q[link].listed != '0) begin
        listed_count_q[link] <= listed_sum[COUNT_W] ? '1 : listed_sum[COUNT_W-1:0];
      end
    end

    assign word_addr[ListedWord] = RL_COUNT_E_ADDR + ADDR_W'(link * RL_COUNT_E_STRIDE);

    // register words
    assign word_addr[Tl] = TL_COUNT_A_ADDR + ADDR_W'(link * TL_COUNT_A_STRIDE);
    assign word_addr[Tl+1] = TL_COUNT_B_ADDR + ADDR_W'(link * TL_COUNT_B_STRIDE);
    assign word_addr[Rl] = RL_COUNT_A_ADDR + ADDR_W'(link * RL_COUNT_A_STRIDE);
    assign word_addr[Rl+1] = RL_COUNT_B_ADDR + ADDR_W'(link * RL_COUNT_B_STRIDE);
    assign word_addr[Rl+2] = RL_COUNT_C_ADDR + ADDR_W'(link * RL_COUNT_C_STRIDE);
    assign word_addr[Rl+3] = RL_COUNT_D_ADDR + ADDR_W'(link * RL_COUNT_D_STRIDE);

    always_comb begin
      word_data[Tl] = '0;
      word_data[Tl][TL_COUNT_A_BAD_FRAMES_LSB+:TL_COUNT_A_BAD_FRAMES_W] = bad_frames_q[link];
      word_data[Tl][TL_COUNT_A_LOCK_LOSSES_LSB+:TL_COUNT_A_LOCK_LOSSES_W] = lock_losses_q[link];
      word_data[Tl+1] = '0;
      word_data[Tl+1][TL_COUNT_B_MISMATCHES_LSB+:TL_COUNT_B_MISMATCHES_W] = mismatches_q[link];
      word_data[Rl] = '0;
      word_data[Rl][RL_COUNT_A_CRC_LSB+:RL_COUNT_A_CRC_W] = rl_count_q[link][0];
      word_data[Rl][RL_COUNT_A_LENGTH_LSB+:RL_COUNT_A_LENGTH_W] = rl_count_q[link][1];
      word_data[Rl+1] = '0;
      word_data[Rl+1][RL_COUNT_B_TIMEOUT_LSB+:RL_COUNT_B_TIMEOUT_W] = rl_count_q[link][2];
      word_data[Rl+1][RL_COUNT_B_MISSING_LSB+:RL_COUNT_B_MISSING_W] = rl_count_q[link][3];
      word_data[Rl+2] = '0;
      word_data[Rl+2][RL_COUNT_C_HEADER_MISMATCH_LSB+:RL_COUNT_C_HEADER_MISMATCH_W] =
          rl_count_q[link][4];
      word_data[Rl+2][RL_COUNT_C_STRAY_WORDS_LSB+:RL_COUNT_C_STRAY_WORDS_W] = rl_count_q[link][5];
      word_data[Rl+3] = '0;
      word_data[Rl+3][RL_COUNT_D_DERAND_SINGLE_LSB+:RL_COUNT_D_DERAND_SINGLE_W] =
          rl_count_q[link][6];
      word_data[Rl+3][RL_COUNT_D_DERAND_DOUBLE_LSB+:RL_COUNT_D_DERAND_DOUBLE_W] =
          rl_count_q[link][7];
      word_data[ListedWord] = '0;
      word_data[ListedWord][RL_COUNT_E_LISTED_LSB+:RL_COUNT_E_LISTED_W] = listed_count_q[link];
    end
  end

  // missing halos per port
  for (genvar port = 0; port < NUM_HALO_PORTS; port++) begin : g_halo
    localparam int unsigned Word = TlWords + RlWords + port;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        halo_count_q[port] <= '0;
      end else if (ctrl_counter_clear) begin
        halo_count_q[port] <= '0;
      end else if (halo_missing_q[port] && halo_count_q[port] != '1) begin
        halo_count_q[port] <= halo_count_q[port] + 1'b1;
      end
    end

    assign word_addr[Word] = HALO_COUNT_ADDR + ADDR_W'(port * HALO_COUNT_STRIDE);
    always_comb begin
      word_data[Word] = '0;
      word_data[Word][HALO_COUNT_COUNT_LSB+:HALO_COUNT_COUNT_W] = halo_count_q[port];
    end
  end

  // latency buffer, event and filter counters
  assign single_event = {
    l1b_events_q.run_merge,
    reject_q,
    l1b_events_q.lost_event,
    l1b_events_q.empty_event,
    l1b_events_q.stale,
    l1b_events_q.ecc_double,
    l1b_events_q.ecc_single
  };

  for (genvar kind = 0; kind < 7; kind++) begin : g_single
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        single_count_q[kind] <= '0;
      end else if (ctrl_counter_clear) begin
        single_count_q[kind] <= '0;
      end else if (single_event[kind] && single_count_q[kind] != '1) begin
        single_count_q[kind] <= single_count_q[kind] + 1'b1;
      end
    end
  end

  // occupancy high-water mark
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_water_q <= '0;
    end else if (ctrl_counter_clear) begin
      high_water_q <= '0;
    end else if (occupancy_q > high_water_q) begin
      high_water_q <= occupancy_q;
    end
  end

  assign word_addr[Single]   = L1B_ECC_SINGLE_ADDR;
  assign word_addr[Single+1] = L1B_ECC_DOUBLE_ADDR;
  assign word_addr[Single+2] = L1B_STALE_ADDR;
  assign word_addr[Single+3] = EMPTY_COUNT_ADDR;
  assign word_addr[Single+4] = LOST_COUNT_ADDR;
  assign word_addr[Single+5] = REJECT_COUNT_ADDR;
  assign word_addr[Single+6] = OCCUPANCY_ADDR;
  assign word_addr[Single+7] = RUN_MERGES_ADDR;

  always_comb begin
    word_data[Single] = '0;
    word_data[Single][L1B_ECC_SINGLE_COUNT_LSB+:L1B_ECC_SINGLE_COUNT_W] = single_count_q[0];
    word_data[Single+1] = '0;
    word_data[Single+1][L1B_ECC_DOUBLE_COUNT_LSB+:L1B_ECC_DOUBLE_COUNT_W] = single_count_q[1];
    word_data[Single+2] = '0;
    word_data[Single+2][L1B_STALE_COUNT_LSB+:L1B_STALE_COUNT_W] = single_count_q[2];
    word_data[Single+3] = '0;
    word_data[Single+3][EMPTY_COUNT_COUNT_LSB+:EMPTY_COUNT_COUNT_W] = single_count_q[3];
    word_data[Single+4] = '0;
    word_data[Single+4][LOST_COUNT_COUNT_LSB+:LOST_COUNT_COUNT_W] = single_count_q[4];
    word_data[Single+5] = '0;
    word_data[Single+5][REJECT_COUNT_COUNT_LSB+:REJECT_COUNT_COUNT_W] = single_count_q[5];
    word_data[Single+6] = '0;
    word_data[Single+6][OCCUPANCY_CURRENT_LSB+:OCCUPANCY_CURRENT_W] = occupancy_q;
    word_data[Single+6][OCCUPANCY_HIGH_WATER_LSB+:OCCUPANCY_HIGH_WATER_W] = high_water_q;
    word_data[Single+7] = '0;
    word_data[Single+7][RUN_MERGES_COUNT_LSB+:RUN_MERGES_COUNT_W] = single_count_q[6];
  end

  // calibration sequencer
  for (genvar kind = 0; kind < CAL_COUNTERS; kind++) begin : g_cal
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cal_count_q[kind] <= '0;
      end else if (ctrl_counter_clear) begin
        cal_count_q[kind] <= '0;
      end else if (cal_event_q[kind] && cal_count_q[kind] != '1) begin
        cal_count_q[kind] <= cal_count_q[kind] + 1'b1;
      end
    end
  end

  assign word_addr[Calibration]   = CAL_COUNT_A_ADDR;
  assign word_addr[Calibration+1] = CAL_COUNT_B_ADDR;
  assign word_addr[Calibration+2] = CAL_COUNT_C_ADDR;

  always_comb begin
    word_data[Calibration] = '0;
    word_data[Calibration][CAL_COUNT_A_FIRED_LSB+:CAL_COUNT_A_FIRED_W] = cal_count_q[0];
    word_data[Calibration][CAL_COUNT_A_READ_OUT_LSB+:CAL_COUNT_A_READ_OUT_W] = cal_count_q[1];
    word_data[Calibration+1] = '0;
    word_data[Calibration+1][CAL_COUNT_B_REFUSED_LSB+:CAL_COUNT_B_REFUSED_W] = cal_count_q[2];
    word_data[Calibration+1][CAL_COUNT_B_MISSED_LSB+:CAL_COUNT_B_MISSED_W] = cal_count_q[3];
    word_data[Calibration+2] = '0;
    word_data[Calibration+2][CAL_COUNT_C_SKIPPED_LSB+:CAL_COUNT_C_SKIPPED_W] = cal_count_q[4];
  end

  // read decode
  always_comb begin
    counters_apb_read.data = '0;
    for (int word = 0; word < NumWords; word++) begin
      word_hit[word] = apb_counters_addr == word_addr[word];
      if (word_hit[word]) begin
        counters_apb_read.data |= word_data[word];
      end
    end
  end

  assign counters_apb_read.hit = |word_hit;
  assign counters_apb_read.read_only = 1'b1;

endmodule
