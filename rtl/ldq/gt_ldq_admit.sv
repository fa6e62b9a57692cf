module gt_ldq_admit
  import gt_pkg::*;
#(
    parameter  int unsigned BUFFER_BEATS = LDQ_BUFFER_BEATS,
    localparam int unsigned Pairs        = BUFFER_BEATS / 2,
    localparam int unsigned PairW        = $clog2(Pairs),
    localparam int unsigned PairCountW   = PairW + 1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // tap stage
    input  logic                            tap_admit_valid,
    input  logic                            tap_admit_header,
    input  logic                            tap_admit_last,
    input  gt_event_type_e                  tap_admit_type,
    input  logic                            tap_admit_cal,
    input  logic           [FRAG_LEN_W-1:0] tap_admit_length,
    // settings
    input  gt_ldq_cfg_t                     csr_ldq_cfg,
    input  logic                            csr_ldq_cfg_write,
    // beats to copy
    output logic                            admit_writer_keep,
    output logic                            admit_writer_odd,
    // pair taken on the local port
    input  logic                            reader_admit_release,
    // status and counter events
    output logic           [  PairCountW:0] admit_fill,
    output logic                            admit_copied,
    output logic                            admit_dropped
);

  logic                      decide;
  logic                      physics;
  logic                      known_type;
  logic                      kind_selected;
  logic                      selected;
  logic                      fits;
  logic                      admit;
  logic                      drop;

  logic [LDQ_PRESCALE_W-1:0] prescale_left_q;
  logic                      prescale_due;
  logic [LDQ_PRESCALE_W-1:0] prescale_reload;

  logic                      copying_q;
  logic                      odd_q;
  logic [    PairCountW-1:0] reserve_pairs;
  logic [         PairW-1:0] first_left;
  logic [         PairW-1:0] left_q;
  logic [         PairW-1:0] left_next;
  logic                      free_valid_q;

  logic [    PairCountW-1:0] fill_q;
  logic [    PairCountW-1:0] room_q;
  logic [    PairCountW-1:0] fill_add;
  logic [    PairCountW-1:0] fill_sub;
  logic                      copied_q;
  logic                      dropped_q;

  // kind of the header in the tap stage
  assign decide          = tap_admit_valid && tap_admit_header;
  assign known_type      = tap_admit_type <= EVENT_FLUSHED;
  assign physics         = tap_admit_type == EVENT_NORMAL && !tap_admit_cal;

  // Prescale count of physics normal fragments, counted down from PRESCALE - 1
  // so that the pick is a compare with zero. A settings write restarts it
  // before a header decided in the same cycle.
  assign prescale_due    = csr_ldq_cfg_write || prescale_left_q == '0;
  assign prescale_reload = csr_ldq_cfg.prescale == '0 ? '0 : csr_ldq_cfg.prescale - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prescale_left_q <= '0;
    end else if (decide && physics) begin
      prescale_left_q <= prescale_due ? prescale_reload : prescale_left_q - 1'b1;
    end else if (csr_ldq_cfg_write) begin
      prescale_left_q <= '0;
    end
  end

  // selection
  always_comb begin
    kind_selected = 1'b0;
    if (tap_admit_cal) begin
      kind_selected = csr_ldq_cfg.select.calibration;
    end else begin
      case (tap_admit_type)
        EVENT_NORMAL:   kind_selected = csr_ldq_cfg.select.normal && prescale_due;
        EVENT_EMPTY:    kind_selected = csr_ldq_cfg.select.empty;
        EVENT_REJECTED: kind_selected = csr_ldq_cfg.select.rejected;
        EVENT_LOST:     kind_selected = csr_ldq_cfg.select.lost;
        EVENT_FLUSHED:  kind_selected = csr_ldq_cfg.select.flushed;
        default:        kind_selected = 1'b0;
      endcase
    end
  end

  assign selected = decide && csr_ldq_cfg.enable && known_type && kind_selected;

  // The fill is always even, so L beats fit exactly when L is at most the
  // room, without rounding L up first.
  assign fits = tap_admit_length <= FRAG_LEN_W'({room_q, 1'b0});
  assign admit = selected && fits;
  assign drop = selected && !fits;

  // pairs of the reservation, and those left after the header's own pair
  assign reserve_pairs = tap_admit_length[PairCountW:1] + PairCountW'(tap_admit_length[0]);
  assign first_left = PairW'((tap_admit_length[PairCountW-1:0] - 1'b1) >> 1);

  // copy in progress and the position of its next beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copying_q <= 1'b0;
      odd_q     <= 1'b0;
    end else if (admit_writer_keep) begin
      copying_q <= !tap_admit_last;
      odd_q     <= !admit_writer_odd && !tap_admit_last;
    end
  end

  assign admit_writer_keep = tap_admit_valid && (tap_admit_header ? admit : copying_q);
  assign admit_writer_odd  = !tap_admit_header && odd_q;

  // Pairs of the reservation not yet begun. The cycle after a trailer they
  // leave the fill, which frees something only for a copy cut short by a
  // resync.
  always_comb begin
    if (tap_admit_header) begin
      left_next = first_left;
    end else if (!odd_q) begin
      left_next = left_q - 1'b1;
    end else begin
      left_next = left_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_q       <= '0;
      free_valid_q <= 1'b0;
    end else begin
      free_valid_q <= admit_writer_keep && tap_admit_last;
      if (admit_writer_keep) begin
        left_q <= left_next;
      end
    end
  end

  // fill and room in pairs, both kept so that admission is one compare
  assign fill_add = admit ? reserve_pairs : '0;
  assign fill_sub = (free_valid_q ? PairCountW'(left_q) : '0) + PairCountW'(reader_admit_release);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
      room_q <= PairCountW'(Pairs);
    end else begin
      fill_q <= fill_q + fill_add - fill_sub;
      room_q <= room_q - fill_add + fill_sub;
    end
  end

  // counter events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copied_q  <= 1'b0;
      dropped_q <= 1'b0;
    end else begin
      copied_q  <= admit;
      dropped_q <= drop;
    end
  end

  assign admit_fill    = {fill_q, 1'b0};
  assign admit_copied  = copied_q;
  assign admit_dropped = dropped_q;

endmodule
