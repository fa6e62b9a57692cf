module gt_l1b_lbuf
  import gt_pkg::*;
  import gt_l1b_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  gt_timing_t                      tcd_timing,
    input  logic           [LB_INDEX_W-1:0] csr_lbuf_latency,
    input  gt_inject_t                      csr_inject,
    output logic                            lbuf_csr_inject_done,
    // trigger path results
    input  gt_prim_t                        tpg_l1b_prim,
    input  logic                            tpg_l1b_valid,
    input  gt_sums_t                        tet_l1b_sums,
    input  logic                            tet_l1b_valid,
    input  gt_srflags_t                     srp_l1b_flags,
    input  logic                            srp_l1b_valid,
    input  gt_candidates_t                  clu_l1b_cand,
    input  logic                            clu_l1b_valid,
    input  gt_met_t                         met_l1b_sums,
    input  logic                            met_l1b_valid,
    // decoded record of the crossing in progress
    output gt_l1b_lookup_t                  lbuf_events_lookup,
    output logic                            lbuf_events_lookup_valid,
    output logic                            lbuf_events_lookup_new
);

  typedef logic [WORD_CODE_W-1:0] code_word_t;

  // primitive part staging, encoded on arrival
  code_word_t          [PRIM_TPG_WORDS-1:0] prims_code;
  code_word_t          [PRIM_TET_WORDS-1:0] sums_code;
  code_word_t          [PRIM_TPG_WORDS-1:0] prims_code_q;
  code_word_t          [PRIM_TET_WORDS-1:0] sums_code_q;
  logic                                     prims_have_q;
  logic                                     sums_have_q;
  logic                [    LB_INDEX_W-1:0] prim_index_q;
  gt_l1b_prim_words_t                       prims_words;
  gt_l1b_sums_words_t                       sums_words;
  logic                                     prim_inject;

  // flag part staging
  code_word_t          [    FLAG_WORDS-1:0] flag_code;
  code_word_t          [    FLAG_WORDS-1:0] flag_code_q;
  logic                                     flag_have_q;
  logic                [    LB_INDEX_W-1:0] flag_index_q;
  gt_l1b_flag_part_t                        flag_words;
  logic                                     flag_inject;

  // candidate part staging
  code_word_t          [    CAND_WORDS-1:0] cand_code;
  code_word_t          [    CAND_WORDS-1:0] cand_code_q;
  logic                                     cand_have_q;
  logic                [    LB_INDEX_W-1:0] cand_index_q;
  gt_l1b_cand_part_t                        cand_words;
  logic                                     cand_inject;
  code_word_t          [    CAND_WORDS-1:0] cand_wdata;

  // sums staging, added into the candidate part at its write
  gt_l1b_cand_part_t                        met_words;
  code_word_t                               met_code;
  code_word_t                               met_code_q;
  logic                                     met_have_q;

  code_word_t                               inject_mask;
  logic                                     unused_inputs;

  // access control
  logic                                     read_armed_q;
  logic                [        XING_W-1:0] read_tag_q;
  logic                                     read_now;
  logic                                     prim_write;
  logic                                     flag_write;
  logic                                     cand_write;
  logic                [      LB_DEPTH-1:0] prim_row_valid_q;
  logic                [      LB_DEPTH-1:0] flag_row_valid_q;
  logic                [      LB_DEPTH-1:0] cand_row_valid_q;
  logic                                     prim_valid_set_q;
  logic                                     flag_valid_set_q;
  logic                                     cand_valid_set_q;
  logic                [    LB_INDEX_W-1:0] prim_valid_index_q;
  logic                [    LB_INDEX_W-1:0] flag_valid_index_q;
  logic                [    LB_INDEX_W-1:0] cand_valid_index_q;

  // decode stage
  logic                                     decode_q;
  logic                [    LB_STAMP_W-1:0] decode_stamp_q;
  logic                [        XING_W-1:0] decode_xing_q;
  logic                                     decode_prim_valid_q;
  logic                                     decode_flag_valid_q;
  logic                                     decode_cand_valid_q;
  logic                [   PRIM_CODE_W-1:0] prim_rdata;
  logic                [   FLAG_CODE_W-1:0] flag_rdata;
  logic                [   CAND_CODE_W-1:0] cand_rdata;
  logic                [    PRIM_WORDS-1:0] prim_single;
  logic                [    PRIM_WORDS-1:0] prim_double;
  logic                [    FLAG_WORDS-1:0] flag_single;
  logic                [    FLAG_WORDS-1:0] flag_double;
  logic                [    CAND_WORDS-1:0] cand_single;
  logic                [    CAND_WORDS-1:0] cand_double;
  gt_l1b_prim_part_t                        prim_part;
  gt_l1b_flag_part_t                        flag_part;
  gt_l1b_cand_part_t                        cand_part;
  gt_l1b_part_status_t                      prim_status;
  gt_l1b_part_status_t                      flag_status;
  gt_l1b_part_status_t                      cand_status;
  gt_l1b_lookup_t                           lookup;

  assign unused_inputs = ^{
    tcd_timing.running,
    tcd_timing.bunch,
    tcd_timing.orbit,
    tcd_timing.bc0,
    tcd_timing.l1a,
    tcd_timing.resync,
    tcd_timing.ecr,
    csr_inject.link,
    tpg_l1b_prim.tower_error,
    tet_l1b_sums.tag,
    clu_l1b_cand.tag.bc0_tag,
    clu_l1b_cand.tag.bunch,
    met_l1b_sums.tag,
    met_words[CAND_MET_WORD*WORD_DATA_W-1:0],
    flag_part.spare,
    cand_part.spare
  };

  // bits flipped by a test injection
  always_comb begin
    for (int bit_index = 0; bit_index < WORD_CODE_W; bit_index++) begin
      inject_mask[bit_index] = (csr_inject.bit_a == INJECT_BIT_W'(bit_index))
          || (csr_inject.bit_b == INJECT_BIT_W'(bit_index));
    end
  end

  assign prim_inject = tpg_l1b_valid && (csr_inject.target == INJECT_LB_PRIM);
  assign flag_inject = srp_l1b_valid && (csr_inject.target == INJECT_LB_FLAG);
  assign cand_inject = clu_l1b_valid && (csr_inject.target == INJECT_LB_CAND);

  // primitive words
  always_comb begin
    prims_words            = '0;
    prims_words.stamp      = tpg_l1b_prim.tag.xing[XING_W-1:LB_INDEX_W];
    prims_words.bc0_tag    = tpg_l1b_prim.tag.bc0_tag;
    prims_words.bunch      = tpg_l1b_prim.tag.bunch;
    prims_words.fine_grain = tpg_l1b_prim.fine_grain;
    prims_words.cet        = tpg_l1b_prim.cet;
  end

  always_comb begin
    sums_words           = '0;
    sums_words.in_window = tet_l1b_sums.in_window;
    sums_words.above_max = tet_l1b_sums.above_max;
    sums_words.above_min = tet_l1b_sums.above_min;
    sums_words.total     = tet_l1b_sums.total;
    sums_words.quadrant  = tet_l1b_sums.quadrant;
  end

  always_comb begin
    flag_words              = '0;
    flag_words.stamp        = srp_l1b_flags.tag.xing[XING_W-1:LB_INDEX_W];
    flag_words.halo_missing = srp_l1b_flags.halo_missing;
    flag_words.tower_error  = srp_l1b_flags.tower_error;
    flag_words.class_code   = srp_l1b_flags.class_code;
    flag_words.flag         = srp_l1b_flags.flag;
  end

  always_comb begin
    cand_words       = '0;
    cand_words.stamp = clu_l1b_cand.tag.xing[XING_W-1:LB_INDEX_W];
    cand_words.count = clu_l1b_cand.count;
    cand_words.cand  = clu_l1b_cand.cand;
  end

  always_comb begin
    met_words     = '0;
    met_words.met = met_l1b_sums.sums;
  end

  // encoders
  for (genvar word = 0; word < PRIM_TPG_WORDS; word++) begin : g_prims_enc
    code_word_t code;

    gt_secded_enc #(
        .DATA_W(WORD_DATA_W)
    ) u_enc (
        .data(prims_words[word*WORD_DATA_W+:WORD_DATA_W]),
        .code(code)
    );

    if (word == 0) begin : g_inject
      assign prims_code[word] = code ^ (prim_inject ? inject_mask : '0);
    end else begin : g_plain
      assign prims_code[word] = code;
    end
  end

  for (genvar word = 0; word < PRIM_TET_WORDS; word++) begin : g_sums_enc
    gt_secded_enc #(
        .DATA_W(WORD_DATA_W)
    ) u_enc (
        .data(sums_words[word*WORD_DATA_W+:WORD_DATA_W]),
        .code(sums_code[word])
    );
  end

  for (genvar word = 0; word < FLAG_WORDS; word++) begin : g_flag_enc
    code_word_t code;

    gt_secded_enc #(
        .DATA_W(WORD_DATA_W)
    ) u_enc (
        .data(flag_words[word*WORD_DATA_W+:WORD_DATA_W]),
        .code(code)
    );

    if (word == 0) begin : g_inject
      assign flag_code[word] = code ^ (flag_inject ? inject_mask : '0);
    end else begin : g_plain
      assign flag_code[word] = code;
    end
  end

  for (genvar word = 0; word < CAND_WORDS; word++) begin : g_cand_enc
    code_word_t code;

    gt_secded_enc #(
        .DATA_W(WORD_DATA_W)
    ) u_enc (
        .data(cand_words[word*WORD_DATA_W+:WORD_DATA_W]),
        .code(code)
    );

    assign cand_code[word] = code
        ^ ((cand_inject && (csr_inject.word == INJECT_WORD_W'(word))) ? inject_mask : '0);
  end

  gt_secded_enc #(
      .DATA_W(WORD_DATA_W)
  ) u_met_enc (
      .data(met_words[CAND_MET_WORD*WORD_DATA_W+:WORD_DATA_W]),
      .code(met_code)
  );

  // staging registers
  always_ff @(posedge clk) begin
    if (tpg_l1b_valid) begin
      prims_code_q <= prims_code;
      prim_index_q <= tpg_l1b_prim.tag.xing[LB_INDEX_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (tet_l1b_valid) begin
      sums_code_q <= sums_code;
    end
  end

  always_ff @(posedge clk) begin
    if (srp_l1b_valid) begin
      flag_code_q  <= flag_code;
      flag_index_q <= srp_l1b_flags.tag.xing[LB_INDEX_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (clu_l1b_valid) begin
      cand_code_q  <= cand_code;
      cand_index_q <= clu_l1b_cand.tag.xing[LB_INDEX_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (met_l1b_valid) begin
      met_code_q <= met_code;
    end
  end

  // The code is linear and the sums fill bits that are zero in the candidate
  // word, so the two codes are added at the write. Each side is then encoded
  // as it arrives, whichever of the two comes last.
  always_comb begin
    cand_wdata                = cand_code_q;
    cand_wdata[CAND_MET_WORD] = cand_code_q[CAND_MET_WORD] ^ met_code_q;
  end

  // A part waits for the first cycle that is not the read phase, so a
  // macro never sees a write and a read together. Each part has its own
  // column of macros, so the writes of different parts may meet. The
  // candidate part also waits for the sums of its crossing.
  assign read_now   = read_armed_q && (tcd_timing.phase == READ_PHASE);
  assign prim_write = prims_have_q && sums_have_q && !read_now;
  assign flag_write = flag_have_q && !read_now;
  assign cand_write = cand_have_q && met_have_q && !read_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prims_have_q <= 1'b0;
      sums_have_q  <= 1'b0;
      flag_have_q  <= 1'b0;
      cand_have_q  <= 1'b0;
      met_have_q   <= 1'b0;
    end else begin
      if (tpg_l1b_valid || prim_write) begin
        prims_have_q <= tpg_l1b_valid;
      end
      if (tet_l1b_valid || prim_write) begin
        sums_have_q <= tet_l1b_valid;
      end
      if (srp_l1b_valid || flag_write) begin
        flag_have_q <= srp_l1b_valid;
      end
      if (clu_l1b_valid || cand_write) begin
        cand_have_q <= clu_l1b_valid;
      end
      if (met_l1b_valid || cand_write) begin
        met_have_q <= met_l1b_valid;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lbuf_csr_inject_done <= 1'b0;
    end else begin
      lbuf_csr_inject_done <= prim_inject || flag_inject || cand_inject;
    end
  end

  // Row valid bits are set one cycle after the write, to keep the read
  // phase compare off the 1,024 row enables. A row is read at the earliest
  // four crossings after its write, so the late bit is never seen.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prim_valid_set_q <= 1'b0;
      flag_valid_set_q <= 1'b0;
      cand_valid_set_q <= 1'b0;
    end else begin
      prim_valid_set_q <= prim_write;
      flag_valid_set_q <= flag_write;
      cand_valid_set_q <= cand_write;
    end
  end

  always_ff @(posedge clk) begin
    if (prim_write) begin
      prim_valid_index_q <= prim_index_q;
    end
    if (flag_write) begin
      flag_valid_index_q <= flag_index_q;
    end
    if (cand_write) begin
      cand_valid_index_q <= cand_index_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prim_row_valid_q <= '0;
    end else if (prim_valid_set_q) begin
      prim_row_valid_q[prim_valid_index_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_row_valid_q <= '0;
    end else if (flag_valid_set_q) begin
      flag_row_valid_q[flag_valid_index_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_row_valid_q <= '0;
    end else if (cand_valid_set_q) begin
      cand_row_valid_q[cand_valid_index_q] <= 1'b1;
    end
  end

  // read request, one per crossing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_armed_q <= 1'b0;
    end else if (tcd_timing.xing_start || read_now) begin
      read_armed_q <= tcd_timing.xing_start;
    end
  end

  always_ff @(posedge clk) begin
    if (tcd_timing.xing_start) begin
      read_tag_q <= tcd_timing.xing - XING_W'(csr_lbuf_latency);
    end
  end

  // macros
  gt_ram_sp #(
      .WIDTH      (PRIM_CODE_W),
      .DEPTH      (LB_DEPTH),
      .MACRO_DEPTH(LB_MACRO_DEPTH),
      .MACRO_WIDTH(LB_MACRO_WIDTH)
  ) u_prim_ram (
      .clk  (clk),
      .ce   (read_now || prim_write),
      .we   (prim_write),
      .addr (read_now ? read_tag_q[LB_INDEX_W-1:0] : prim_index_q),
      .wdata({sums_code_q, prims_code_q}),
      .rdata(prim_rdata)
  );

  gt_ram_sp #(
      .WIDTH      (FLAG_CODE_W),
      .DEPTH      (LB_DEPTH),
      .MACRO_DEPTH(LB_MACRO_DEPTH),
      .MACRO_WIDTH(LB_MACRO_WIDTH)
  ) u_flag_ram (
      .clk  (clk),
      .ce   (read_now || flag_write),
      .we   (flag_write),
      .addr (read_now ? read_tag_q[LB_INDEX_W-1:0] : flag_index_q),
      .wdata(flag_code_q),
      .rdata(flag_rdata)
  );

  gt_ram_sp #(
      .WIDTH      (CAND_CODE_W),
      .DEPTH      (LB_DEPTH),
      .MACRO_DEPTH(LB_MACRO_DEPTH),
      .MACRO_WIDTH(LB_MACRO_WIDTH)
  ) u_cand_ram (
      .clk  (clk),
      .ce   (read_now || cand_write),
      .we   (cand_write),
      .addr (read_now ? read_tag_q[LB_INDEX_W-1:0] : cand_index_q),
      .wdata(cand_wdata),
      .rdata(cand_rdata)
  );

  // decode stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_q <= 1'b0;
    end else begin
      decode_q <= read_now;
    end
  end

  always_ff @(posedge clk) begin
    if (read_now) begin
      decode_stamp_q      <= read_tag_q[XING_W-1:LB_INDEX_W];
      decode_xing_q       <= tcd_timing.xing;
      decode_prim_valid_q <= prim_row_valid_q[read_tag_q[LB_INDEX_W-1:0]];
      decode_flag_valid_q <= flag_row_valid_q[read_tag_q[LB_INDEX_W-1:0]];
      decode_cand_valid_q <= cand_row_valid_q[read_tag_q[LB_INDEX_W-1:0]];
    end
  end

  for (genvar word = 0; word < PRIM_WORDS; word++) begin : g_prim_dec
    gt_secded_dec #(
        .DATA_W(WORD_DATA_W)
    ) u_dec (
        .code        (prim_rdata[word*WORD_CODE_W+:WORD_CODE_W]),
        .data        (prim_part[word*WORD_DATA_W+:WORD_DATA_W]),
        .single_error(prim_single[word]),
        .double_error(prim_double[word])
    );
  end

  for (genvar word = 0; word < FLAG_WORDS; word++) begin : g_flag_dec
    gt_secded_dec #(
        .DATA_W(WORD_DATA_W)
    ) u_dec (
        .code        (flag_rdata[word*WORD_CODE_W+:WORD_CODE_W]),
        .data        (flag_part[word*WORD_DATA_W+:WORD_DATA_W]),
        .single_error(flag_single[word]),
        .double_error(flag_double[word])
    );
  end

  for (genvar word = 0; word < CAND_WORDS; word++) begin : g_cand_dec
    gt_secded_dec #(
        .DATA_W(WORD_DATA_W)
    ) u_dec (
        .code        (cand_rdata[word*WORD_CODE_W+:WORD_CODE_W]),
        .data        (cand_part[word*WORD_DATA_W+:WORD_DATA_W]),
        .single_error(cand_single[word]),
        .double_error(cand_double[word])
    );
  end

  // A row never written holds no meaningful check bits, so its ecc result is
  // ignored and it counts as stale only. Corrections are reported only for a
  // part that is good.
  always_comb begin
    prim_status.double_error = decode_prim_valid_q && (|prim_double);
    prim_status.stale = !decode_prim_valid_q
        || (!prim_status.double_error
            && (prim_part.prims.stamp != decode_stamp_q));
    prim_status.corrected_words = '0;
    if (!prim_status.double_error && !prim_status.stale) begin
      prim_status.corrected_words = WORD_COUNT_W'($countones(prim_single));
    end

    flag_status.double_error = decode_flag_valid_q && (|flag_double);
    flag_status.stale = !decode_flag_valid_q
        || (!flag_status.double_error
            && (flag_part.stamp != decode_stamp_q));
    flag_status.corrected_words = '0;
    if (!flag_status.double_error && !flag_status.stale) begin
      flag_status.corrected_words = WORD_COUNT_W'($countones(flag_single));
    end

    cand_status.double_error = decode_cand_valid_q && (|cand_double);
    cand_status.stale = !decode_cand_valid_q
        || (!cand_status.double_error
            && (cand_part.stamp != decode_stamp_q));
    cand_status.corrected_words = '0;
    if (!cand_status.double_error && !cand_status.stale) begin
      cand_status.corrected_words = WORD_COUNT_W'($countones(cand_single));
    end
  end

  // record with bad parts replaced
  always_comb begin
    lookup                    = '0;
    lookup.xing               = decode_xing_q;
    lookup.prim_status        = prim_status;
    lookup.flag_status        = flag_status;
    lookup.cand_status        = cand_status;
    lookup.record.prim_single = prim_status.corrected_words != '0;
    lookup.record.prim_bad    = prim_status.double_error || prim_status.stale;
    lookup.record.flag_single = flag_status.corrected_words != '0;
    lookup.record.flag_bad    = flag_status.double_error || flag_status.stale;
    lookup.record.cand_single = cand_status.corrected_words != '0;
    lookup.record.cand_bad    = cand_status.double_error || cand_status.stale;

    if (!lookup.record.prim_bad) begin
      lookup.record.cet        = prim_part.prims.cet;
      lookup.record.fine_grain = prim_part.prims.fine_grain;
      lookup.record.bc0_tag    = prim_part.prims.bc0_tag;
      lookup.record.bunch      = prim_part.prims.bunch;
      lookup.record.in_window  = prim_part.sums.in_window;
      lookup.record.above_max  = prim_part.sums.above_max;
      lookup.record.above_min  = prim_part.sums.above_min;
      lookup.record.total      = prim_part.sums.total;
      lookup.record.quadrant   = prim_part.sums.quadrant;
    end

    if (lookup.record.flag_bad) begin
      lookup.record.flag = {NUM_TOWERS{FLAG_FORCED}};
    end else begin
      lookup.record.flag         = flag_part.flag;
      lookup.record.class_code   = flag_part.class_code;
      lookup.record.tower_error  = flag_part.tower_error;
      lookup.record.halo_missing = flag_part.halo_missing;
    end

    if (!lookup.record.cand_bad) begin
      lookup.record.cand_count = cand_part.count;
      lookup.record.cand       = cand_part.cand;
      lookup.record.met        = cand_part.met;
    end
  end

  always_ff @(posedge clk) begin
    if (decode_q) begin
      lbuf_events_lookup <= lookup;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lbuf_events_lookup_valid <= 1'b0;
      lbuf_events_lookup_new   <= 1'b0;
    end else begin
      lbuf_events_lookup_new <= decode_q;
      if (decode_q) begin
        lbuf_events_lookup_valid <= 1'b1;
      end
    end
  end

endmodule
