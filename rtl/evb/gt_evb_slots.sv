module gt_evb_slots
  import gt_pkg::*;
  import gt_evb_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              tcd_resync,
    // closes of every link
    input  gt_close_t    [   NUM_LINKS-1:0]                   rin_evb_close,
    input  logic         [   NUM_LINKS-1:0]                   rin_evb_close_valid,
    // slot closed on every link, to the energy filter
    output logic                                              slots_filter_valid,
    output logic         [      SLOT_W-1:0]                   slots_filter_slot,
    output gt_evb_part_t [NUM_BUILDERS-1:0]                   slots_filter_part,
    output logic                                              slots_filter_incomplete,
    input  logic                                              filter_slots_decide,
    input  logic         [      SLOT_W-1:0]                   filter_slots_slot,
    input  logic                                              filter_slots_reject,
    // builders
    input  logic         [NUM_BUILDERS-1:0]                   build_slots_pass,
    input  logic         [NUM_BUILDERS-1:0][      SLOT_W-1:0] build_slots_pass_slot,
    output logic         [   NUM_SLOTS-1:0][   NUM_LINKS-1:0] slots_build_closed,
    output logic         [   NUM_SLOTS-1:0]                   slots_build_decided,
    output logic         [   NUM_SLOTS-1:0]                   slots_build_reject,
    output logic         [   NUM_SLOTS-1:0][NUM_BUILDERS-1:0] slots_build_passed,
    // release of the oldest slot
    output logic                                              evb_release
);

  logic         [   NUM_LINKS-1:0]                    close_ok;
  logic         [   NUM_LINKS-1:0]                    close_bad;
  logic         [   NUM_LINKS-1:0]                    hold_valid_q;
  gt_evb_hold_t [   NUM_LINKS-1:0]                    hold_q;
  logic         [   NUM_LINKS-1:0]                    drain_pick;
  logic         [NUM_BUILDERS-1:0]                    drain_valid;
  gt_evb_hold_t [NUM_BUILDERS-1:0]                    drain_hold;
  logic         [NUM_BUILDERS-1:0][TOWER_INDEX_W-1:0] drain_link;
  logic         [NUM_BUILDERS-1:0]                    add_valid_q;
  gt_evb_hold_t [NUM_BUILDERS-1:0]                    add_hold_q;
  logic         [NUM_BUILDERS-1:0][TOWER_INDEX_W-1:0] add_link_q;
  logic         [NUM_BUILDERS-1:0][    NUM_SLOTS-1:0] add_slot_q;
  gt_evb_part_t [   NUM_SLOTS-1:0][ NUM_BUILDERS-1:0] add_sum;
  logic         [   NUM_LINKS-1:0]                    landed;
  logic         [   NUM_LINKS-1:0][       SLOT_W-1:0] landed_slot;

  logic         [   NUM_SLOTS-1:0][    NUM_LINKS-1:0] closed_q;
  logic         [   NUM_SLOTS-1:0]                    incomplete_q;
  logic         [   NUM_SLOTS-1:0]                    fired_q;
  logic         [   NUM_SLOTS-1:0]                    decided_q;
  logic         [   NUM_SLOTS-1:0]                    reject_q;
  logic         [   NUM_SLOTS-1:0][ NUM_BUILDERS-1:0] passed_q;
  gt_evb_part_t [   NUM_SLOTS-1:0][ NUM_BUILDERS-1:0] part_q;

  logic         [      SLOT_W-1:0]                    filter_head_q;
  logic         [      SLOT_W-1:0]                    release_head_q;
  logic                                               fire;
  logic                                               release_now;
  logic                                               release_q;

  logic                                               fire_q;
  logic         [      SLOT_W-1:0]                    fire_slot_q;
  gt_evb_part_t [NUM_BUILDERS-1:0]                    fire_part_q;
  logic                                               fire_incomplete_q;

  // Closes, the ones with data wait for their builder's adder. The readout
  // inputs send the close valid straight from a register, so a close of the
  // cycle before a resync can arrive with it. It is dropped, because the
  // resync clears every slot.
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_close
    assign close_ok[link] = rin_evb_close_valid[link] && !tcd_resync
        && rin_evb_close[link].status == CLOSE_OK;
    assign close_bad[link] = rin_evb_close_valid[link] && !tcd_resync
        && rin_evb_close[link].status != CLOSE_OK;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= '0;
    end else if (tcd_resync) begin
      hold_valid_q <= '0;
    end else begin
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (close_ok[link]) begin
          hold_valid_q[link] <= 1'b1;
        end else if (drain_pick[link]) begin
          hold_valid_q[link] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (close_ok[link]) begin
        hold_q[link].slot         <= rin_evb_close[link].slot;
        hold_q[link].kept_sum     <= rin_evb_close[link].kept_sum;
        hold_q[link].forced_count <= rin_evb_close[link].forced_count;
        hold_q[link].other_count  <= rin_evb_close[link].other_count;
      end
    end
  end

  // one held close per builder and cycle, lowest link first
  for (genvar builder = 0; builder < NUM_BUILDERS; builder++) begin : g_drain
    logic [LINKS_PER_BUILDER-1:0] waiting;
    logic [LINKS_PER_BUILDER-1:0] pick;

    assign waiting = hold_valid_q[builder*LINKS_PER_BUILDER+:LINKS_PER_BUILDER];
    assign pick = waiting & ~(waiting - 1'b1);
    assign drain_pick[builder*LINKS_PER_BUILDER+:LINKS_PER_BUILDER] = pick;
    assign drain_valid[builder] = |waiting;

    always_comb begin
      drain_hold[builder] = '0;
      drain_link[builder] = '0;
      for (int link = 0; link < LINKS_PER_BUILDER; link++) begin
        if (pick[link]) begin
          drain_hold[builder] = drain_hold[builder] | hold_q[builder*LINKS_PER_BUILDER+link];
          drain_link[builder] = drain_link[builder] | TOWER_INDEX_W'(link);
        end
      end
    end
  end

  // closes whose sums land this cycle
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_landed
    localparam int unsigned Builder = link / LINKS_PER_BUILDER;
    assign landed[link] = add_valid_q[Builder] &&
        add_link_q[Builder] == TOWER_INDEX_W'(link % LINKS_PER_BUILDER);
    assign landed_slot[link] = add_hold_q[Builder].slot;
  end

  // slot table
  assign fire = (&closed_q[filter_head_q]) && !fired_q[filter_head_q];
  assign release_now = decided_q[release_head_q] && (&passed_q[release_head_q]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_q     <= '0;
      incomplete_q <= '0;
      fired_q      <= '0;
      decided_q    <= '0;
      reject_q     <= '0;
      passed_q     <= '0;
    end else if (tcd_resync) begin
      closed_q     <= '0;
      incomplete_q <= '0;
      fired_q      <= '0;
      decided_q    <= '0;
      reject_q     <= '0;
      passed_q     <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (release_now && release_head_q == SLOT_W'(slot)) begin
          closed_q[slot]     <= '0;
          incomplete_q[slot] <= 1'b0;
          fired_q[slot]      <= 1'b0;
          decided_q[slot]    <= 1'b0;
          reject_q[slot]     <= 1'b0;
          passed_q[slot]     <= '0;
        end else begin
          for (int link = 0; link < NUM_LINKS; link++) begin
            if ((close_bad[link] && rin_evb_close[link].slot == SLOT_W'(slot)) ||
                (landed[link] && landed_slot[link] == SLOT_W'(slot))) begin
              closed_q[slot][link] <= 1'b1;
            end
          end
          for (int link = 0; link < NUM_LINKS; link++) begin
            if (close_bad[link] && rin_evb_close[link].slot == SLOT_W'(slot)) begin
              incomplete_q[slot] <= 1'b1;
            end
          end
          if (fire && filter_head_q == SLOT_W'(slot)) begin
            fired_q[slot] <= 1'b1;
          end
          if (filter_slots_decide && filter_slots_slot == SLOT_W'(slot)) begin
            decided_q[slot] <= 1'b1;
            reject_q[slot]  <= filter_slots_reject;
          end
          for (int builder = 0; builder < NUM_BUILDERS; builder++) begin
            if (build_slots_pass[builder] && build_slots_pass_slot[builder] == SLOT_W'(slot)) begin
              passed_q[slot][builder] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // one adder per builder, the slot's sum read and written back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_valid_q <= '0;
    end else if (tcd_resync) begin
      add_valid_q <= '0;
    end else begin
      add_valid_q <= drain_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int builder = 0; builder < NUM_BUILDERS; builder++) begin
      if (drain_valid[builder]) begin
        add_hold_q[builder] <= drain_hold[builder];
        add_link_q[builder] <= drain_link[builder];
        add_slot_q[builder] <= NUM_SLOTS'(1) << drain_hold[builder].slot;
      end
    end
  end

  // Every slot has its own adders, so the sum does not wait for a read
  // through the slot mux.
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_add
    for (genvar builder = 0; builder < NUM_BUILDERS; builder++) begin : g_builder
      assign add_sum[slot][builder].kept_sum = part_q[slot][builder].kept_sum +
          PART_SUM_W'(add_hold_q[builder].kept_sum);
      assign add_sum[slot][builder].forced_count = part_q[slot][builder].forced_count +
          PART_COUNT_W'(add_hold_q[builder].forced_count);
      assign add_sum[slot][builder].other_count = part_q[slot][builder].other_count +
          PART_COUNT_W'(add_hold_q[builder].other_count);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_q <= '0;
    end else if (tcd_resync) begin
      part_q <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        for (int builder = 0; builder < NUM_BUILDERS; builder++) begin
          if (release_now && release_head_q == SLOT_W'(slot)) begin
            part_q[slot][builder] <= '0;
          end else if (add_valid_q[builder] && add_slot_q[builder][slot]) begin
            part_q[slot][builder] <= add_sum[slot][builder];
          end
        end
      end
    end
  end

  // filter and release heads, both in ring order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filter_head_q  <= '0;
      release_head_q <= '0;
      release_q      <= 1'b0;
    end else if (tcd_resync) begin
      filter_head_q  <= '0;
      release_head_q <= '0;
      release_q      <= 1'b0;
    end else begin
      if (fire) begin
        filter_head_q <= filter_head_q + 1'b1;
      end
      if (release_now) begin
        release_head_q <= release_head_q + 1'b1;
      end
      release_q <= release_now;
    end
  end

  // sums of the closed slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fire_q <= 1'b0;
    end else begin
      fire_q <= fire && !tcd_resync;
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      fire_slot_q       <= filter_head_q;
      fire_part_q       <= part_q[filter_head_q];
      fire_incomplete_q <= incomplete_q[filter_head_q];
    end
  end

  assign slots_filter_valid = fire_q;
  assign slots_filter_slot = fire_slot_q;
  assign slots_filter_part = fire_part_q;
  assign slots_filter_incomplete = fire_incomplete_q;

  assign slots_build_closed = closed_q;
  assign slots_build_decided = decided_q;
  assign slots_build_reject = reject_q;
  assign slots_build_passed = passed_q;

  // The release leaves from its register, so it can fall in a resync cycle.
  // The latency buffer and the readout inputs give the resync priority.
  assign evb_release = release_q;

endmodule
