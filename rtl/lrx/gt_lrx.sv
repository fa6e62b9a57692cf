module gt_lrx
  import gt_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic          [LINK_WORD_W-1:0] tl_lrx_data,
    input  logic                            tl_lrx_valid,
    input  gt_lrx_cfg_t                     csr_lrx_cfg,
    // newest record, held; valid pulses in the cycle a record completes
    output gt_link_rec_t                    lrx_bxa_rec,
    output logic                            lrx_bxa_rec_valid,
    output logic                            lrx_csr_locked,
    output gt_tl_events_t                   lrx_csr_events
);

  localparam int unsigned PositionW = $clog2(FRAME_WORDS);
  localparam int unsigned GoodCountW = 2;
  localparam logic [GoodCountW-1:0] GoodCountLock = 2'd3;
  localparam gt_link_rec_t UnlockedRec = '{unlocked: 1'b1, default: '0};

  logic                                                check_valid;
  logic          [      PositionW-1:0]                 check_position;
  logic                                                check_good;
  logic                                                check_bc0;
  logic          [        BUNCH_W-1:0]                 check_bunch;
  logic          [STRIPS_PER_LINK-1:0][   STRIP_W-1:0] check_strips;

  logic          [    FRAME_WORDS-1:0][GoodCountW-1:0] good_count_q;
  logic                                                locked_q;
  logic          [      PositionW-1:0]                 lock_position_q;
  logic          [ UNLOCK_COUNT_W-1:0]                 bad_count_q;
  gt_link_rec_t                                        rec_q;
  logic                                                rec_valid_q;
  gt_tl_events_t                                       events_q;

  logic          [     GoodCountW-1:0]                 good_count;
  logic          [     GoodCountW-1:0]                 good_count_next;
  logic                                                at_lock;
  logic                                                acquire;
  logic                                                deliver;
  logic                                                bad_frame;
  logic          [ UNLOCK_COUNT_W-1:0]                 unlock_limit;
  logic          [ UNLOCK_COUNT_W-1:0]                 bad_count_next;
  logic                                                unlock;
  gt_link_rec_t                                        rec;

  gt_lrx_check u_check (
      .clk                (clk),
      .rst_n              (rst_n),
      .tl_lrx_data        (tl_lrx_data),
      .tl_lrx_valid       (tl_lrx_valid),
      .check_hunt_valid   (check_valid),
      .check_hunt_position(check_position),
      .check_hunt_good    (check_good),
      .check_hunt_bc0     (check_bc0),
      .check_hunt_bunch   (check_bunch),
      .check_hunt_strips  (check_strips)
  );

  // hunter count of the position that ends here
  assign good_count = good_count_q[check_position];

  always_comb begin
    good_count_next = '0;
    if (check_good) begin
      good_count_next = (good_count == GoodCountLock) ? GoodCountLock : good_count + 1'b1;
    end
  end

  // lock decisions
  assign unlock_limit = (csr_lrx_cfg.unlock_count == '0) ? UNLOCK_COUNT_W'(1)
                                                         : csr_lrx_cfg.unlock_count;
  assign at_lock = locked_q && (check_position == lock_position_q);
  assign acquire = check_good && (good_count_next == GoodCountLock) && !at_lock;
  assign bad_frame = at_lock && !check_good;
  assign bad_count_next = bad_count_q + 1'b1;
  assign unlock = bad_frame && (bad_count_next >= unlock_limit);
  assign deliver = check_valid && (acquire || at_lock);

  // record of the frame
  always_comb begin
    rec = '0;
    if (check_good) begin
      rec.bc0    = check_bc0;
      rec.bunch  = check_bunch;
      rec.strips = check_strips;
    end else begin
      rec.error    = 1'b1;
      rec.unlocked = unlock;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      good_count_q <= '0;
    end else if (check_valid) begin
      good_count_q[check_position] <= good_count_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q        <= 1'b0;
      lock_position_q <= '0;
      bad_count_q     <= '0;
    end else if (check_valid) begin
      if (acquire) begin
        locked_q        <= 1'b1;
        lock_position_q <= check_position;
        bad_count_q     <= '0;
      end else if (unlock) begin
        locked_q    <= 1'b0;
        bad_count_q <= '0;
      end else if (bad_frame) begin
        bad_count_q <= bad_count_next;
      end else if (at_lock) begin
        bad_count_q <= '0;
      end
    end
  end

  // records and counter events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_q <= UnlockedRec;
    end else if (deliver) begin
      rec_q <= rec;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_q <= 1'b0;
      events_q    <= '0;
    end else begin
      rec_valid_q        <= deliver;
      events_q.bad_frame <= check_valid && bad_frame;
      events_q.lock_lost <= check_valid && unlock;
      events_q.mismatch  <= 1'b0;
    end
  end

  assign lrx_bxa_rec       = rec_q;
  assign lrx_bxa_rec_valid = rec_valid_q;
  assign lrx_csr_locked    = locked_q;
  assign lrx_csr_events    = events_q;

endmodule
