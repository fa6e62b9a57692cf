module gt_csr_scrub
  import gt_regs_pkg::*;
  import gt_csr_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    // active copies
    input  logic         [  SHADOW_WORDS-1:0][DATA_W-1:0] shadow_active,
    input  logic         [  SHADOW_WORDS-1:0]             shadow_active_parity,
    // repair request, one cycle
    output logic                                          scrub_shadow_repair,
    output logic         [SHADOW_INDEX_W-1:0]             scrub_shadow_repair_index,
    // PARITY_STATUS
    input  logic                                          ctrl_counter_clear,
    input  logic         [        ADDR_W-1:0]             apb_scrub_addr,
    output gt_csr_read_t                                  scrub_apb_read
);

  localparam logic [SHADOW_INDEX_W-1:0] LastIndex = SHADOW_INDEX_W'(SHADOW_WORDS - 1);
  localparam int unsigned PaddedWords = 2 ** SHADOW_INDEX_W;

  // tables padded to a power of two, so no index can pass their end
  localparam logic [PaddedWords-1:0][ADDR_W-1:0] PaddedAddr = (PaddedWords * ADDR_W)'(SHADOW_ADDR);

  logic [   PaddedWords-1:0][DATA_W-1:0] padded_active;
  logic [   PaddedWords-1:0]             padded_parity;

  logic [SHADOW_INDEX_W-1:0]             index_s0_q;
  logic [SHADOW_INDEX_W-1:0]             index_s1_q;
  logic [SHADOW_INDEX_W-1:0]             index_s2_q;
  logic [        DATA_W-1:0]             word_s1_q;
  logic                                  parity_s1_q;
  logic                                  bad_s2_q;
  logic [       COUNT_W-1:0]             count_q;
  logic [        ADDR_W-1:0]             last_addr_q;
  logic [        DATA_W-1:0]             status_word;

  assign padded_active = (PaddedWords * DATA_W)'(shadow_active);
  assign padded_parity = PaddedWords'(shadow_active_parity);

  // walk the active words in address order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_s0_q <= '0;
    end else begin
      index_s0_q <= index_s0_q == LastIndex ? '0 : index_s0_q + 1'b1;
    end
  end

  // read the word and its parity
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_s1_q  <= '0;
      word_s1_q   <= '0;
      parity_s1_q <= 1'b0;
    end else begin
      index_s1_q  <= index_s0_q;
      word_s1_q   <= padded_active[index_s0_q];
      parity_s1_q <= padded_parity[index_s0_q];
    end
  end

  // check
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_s2_q <= '0;
      bad_s2_q   <= 1'b0;
    end else begin
      index_s2_q <= index_s1_q;
      bad_s2_q   <= ^{word_s1_q, parity_s1_q};
    end
  end

  // A word that is applied or injected while it is in this pipeline is
  // still repaired from its last applied copy, which then holds the same
  // value as a fresh apply would.
  assign scrub_shadow_repair = bad_s2_q;
  assign scrub_shadow_repair_index = index_s2_q;

  // parity status, the count saturates and clears with the error counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (ctrl_counter_clear) begin
      count_q <= '0;
    end else if (bad_s2_q && count_q != '1) begin
      count_q <= count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_addr_q <= '0;
    end else if (bad_s2_q) begin
      last_addr_q <= PaddedAddr[index_s2_q];
    end
  end

  always_comb begin
    status_word = '0;
    status_word[PARITY_STATUS_COUNT_LSB+:PARITY_STATUS_COUNT_W] = count_q;
    status_word[PARITY_STATUS_LAST_ADDR_LSB+:PARITY_STATUS_LAST_ADDR_W] = last_addr_q;
  end

  assign scrub_apb_read.hit = apb_scrub_addr == PARITY_STATUS_ADDR;
  assign scrub_apb_read.read_only = 1'b1;
  assign scrub_apb_read.data = scrub_apb_read.hit ? status_word : '0;

endmodule
