module gt_csr_shadow
  import gt_regs_pkg::*;
  import gt_csr_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    // register access
    input  logic          [          ADDR_W-1:0]             apb_shadow_addr,
    output gt_csr_read_t                                     shadow_apb_read,
    input  gt_csr_write_t                                    apb_shadow_write,
    // auto-align result for the staging delays
    input  logic                                             bxa_shadow_delay_write,
    // the auto-align result belongs to an apply that has passed
    input  logic                                             bxa_shadow_delay_apply,
    input  logic          [LINK_DELAY_COUNT-1:0][DATA_W-1:0] bxa_shadow_delay,
    // apply at BC0
    input  logic                                             tcd_shadow_apply,
    // error injection into an active word
    input  logic                                             ctrl_shadow_inject,
    input  logic          [          ADDR_W-1:0]             ctrl_shadow_inject_addr,
    input  logic          [                 6:0]             ctrl_shadow_inject_bit,
    // repair from the last applied copy
    input  logic                                             scrub_shadow_repair,
    input  logic          [  SHADOW_INDEX_W-1:0]             scrub_shadow_repair_index,
    // active copies
    output logic          [    SHADOW_WORDS-1:0][DATA_W-1:0] shadow_active,
    output logic          [    SHADOW_WORDS-1:0]             shadow_active_parity,
    // words for the logic
    output logic          [    SHADOW_WORDS-1:0][DATA_W-1:0] shadow_config
);

  localparam int unsigned BitIndexW = $clog2(DATA_W);

  logic [SHADOW_WORDS-1:0][DATA_W-1:0] staging_q;
  logic [SHADOW_WORDS-1:0][DATA_W-1:0] applied_q;
  logic [SHADOW_WORDS-1:0]             applied_parity_q;
  logic [SHADOW_WORDS-1:0]             read_hit;
  logic [SHADOW_WORDS-1:0][DATA_W-1:0] read_word;
  logic [SHADOW_WORDS-1:0]             inject_hit_q;
  logic [      DATA_W-1:0]             inject_flip_q;
  logic                                read_active;
  logic [      ADDR_W-1:0]             read_staging_addr;
  logic [      ADDR_W-1:0]             inject_staging_addr;

  // injection decode, one cycle ahead of the flip
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_flip_q <= '0;
    end else if (ctrl_shadow_inject) begin
      inject_flip_q <= '0;
      if (ctrl_shadow_inject_bit < 7'(DATA_W)) begin
        inject_flip_q[BitIndexW'(ctrl_shadow_inject_bit)] <= 1'b1;
      end
    end
  end

  assign read_active = |(apb_shadow_addr & ACTIVE_OFFSET);
  assign read_staging_addr = apb_shadow_addr & ~ACTIVE_OFFSET;
  assign inject_staging_addr = ctrl_shadow_inject_addr & ~ACTIVE_OFFSET;

  for (genvar word = 0; word < SHADOW_WORDS; word++) begin : g_word
    localparam logic [DATA_W-1:0] Mask = SHADOW_MASK[word];
    localparam logic [DATA_W-1:0] Reset = SHADOW_RESET[word];
    localparam bit IsDelay = word >= LINK_DELAY_SHADOW
        && word < LINK_DELAY_SHADOW + LINK_DELAY_COUNT * LINK_DELAY_SHADOW_STEP;
    localparam bit ApplyAtWrite = SHADOW_APPLY_WRITE[word];

    logic              write_hit;
    logic              write_apply;
    logic              delay_hit;
    logic              delay_load;
    logic [DATA_W-1:0] delay_word;
    logic              repair_hit;
    logic [DATA_W-1:0] staging_d;
    logic [DATA_W-1:0] active_d;
    logic              parity_d;
    logic              active_load;
    logic              active_bad;
    logic [DATA_W-1:0] config_d;

    // staging, auto-align first and software on top
    assign write_hit = apb_shadow_write.valid && apb_shadow_write.addr == SHADOW_ADDR[word];
    if (IsDelay) begin : g_delay
      localparam int unsigned DelayIndex = (word - LINK_DELAY_SHADOW) / LINK_DELAY_SHADOW_STEP;
      assign delay_hit  = bxa_shadow_delay_write;
      assign delay_word = bxa_shadow_delay[DelayIndex] & Mask;
    end else begin : g_no_delay
      assign delay_hit  = 1'b0;
      assign delay_word = '0;
    end

    assign delay_load  = delay_hit && bxa_shadow_delay_apply;

    // a word applied by its own write takes it into every copy, ahead of any apply or repair
    assign write_apply = ApplyAtWrite && write_hit;

    always_comb begin
      staging_d = staging_q[word];
      if (delay_hit) begin
        staging_d = delay_word;
      end
      if (write_hit) begin
        staging_d = masked_write(staging_d, apb_shadow_write.data, apb_shadow_write.mask, Mask);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        staging_q[word] <= Reset;
      end else if (write_hit || delay_hit) begin
        staging_q[word] <= staging_d;
      end
    end

    // last applied copy and its parity
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        applied_q[word] <= Reset;
        applied_parity_q[word] <= ^Reset;
      end else if (write_apply) begin
        applied_q[word] <= staging_d;
        applied_parity_q[word] <= ^staging_d;
      end else if (delay_load) begin
        applied_q[word] <= delay_word;
        applied_parity_q[word] <= ^delay_word;
      end else if (tcd_shadow_apply) begin
        applied_q[word] <= staging_q[word];
        applied_parity_q[word] <= ^staging_q[word];
      end
    end

    // active copy, loaded at BC0 or by its write, with a late auto-align
    // result or repaired, then flipped by an injection
    assign repair_hit = scrub_shadow_repair && scrub_shadow_repair_index == SHADOW_INDEX_W'(word);

    always_comb begin
      active_d = shadow_active[word];
      parity_d = shadow_active_parity[word];
      if (write_apply) begin
        active_d = staging_d;
        parity_d = ^staging_d;
      end else if (delay_load) begin
        active_d = delay_word;
        parity_d = ^delay_word;
      end else if (tcd_shadow_apply) begin
        active_d = staging_q[word];
        parity_d = ^staging_q[word];
      end else if (repair_hit) begin
        active_d = applied_q[word];
        parity_d = applied_parity_q[word];
      end
      if (inject_hit_q[word]) begin
        active_d = active_d ^ (inject_flip_q & Mask);
      end
    end

    assign active_load = write_apply || tcd_shadow_apply || delay_load || repair_hit
        || inject_hit_q[word];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shadow_active[word] <= Reset;
        shadow_active_parity[word] <= ^Reset;
      end else if (active_load) begin
        shadow_active[word] <= active_d;
        shadow_active_parity[word] <= parity_d;
      end
    end

    // The logic takes the last applied copy while the active parity is bad,
    // so no unit sees an upset. The apply loads this register together with
    // the active copy, so it adds no cycle before any use.
    assign active_bad = ^{shadow_active[word], shadow_active_parity[word]};

    always_comb begin
      if (write_apply) begin
        config_d = staging_d;
      end else if (delay_load) begin
        config_d = delay_word;
      end else if (tcd_shadow_apply) begin
        config_d = staging_q[word];
      end else if (active_bad) begin
        config_d = applied_q[word];
      end else begin
        config_d = shadow_active[word];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shadow_config[word] <= Reset;
      end else begin
        shadow_config[word] <= config_d & Mask;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        inject_hit_q[word] <= 1'b0;
      end else begin
        inject_hit_q[word] <= ctrl_shadow_inject && inject_staging_addr == SHADOW_ADDR[word];
      end
    end

    // read decode, staging at the address and active at the address plus 0x8000
    assign read_hit[word] = read_staging_addr == SHADOW_ADDR[word];
    assign read_word[word] = !read_hit[word] ? '0
        : read_active ? shadow_active[word] : staging_q[word];
  end

  always_comb begin
    shadow_apb_read.data = '0;
    for (int word = 0; word < SHADOW_WORDS; word++) begin
      shadow_apb_read.data |= read_word[word];
    end
  end

  assign shadow_apb_read.hit = |read_hit;
  assign shadow_apb_read.read_only = read_active;

endmodule
