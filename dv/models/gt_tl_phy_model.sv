module gt_tl_phy_model #(
    parameter int unsigned LINK  = 0,
    parameter int unsigned DEPTH = 8192,
    parameter string       PATH  = "stim"
) (
    input  logic        clk,
    input  logic        load,
    input  logic [31:0] next_cycle,
    output logic [31:0] tl_data,
    output logic        tl_valid
);

  localparam int unsigned ENTRY_W = 32 + 4 + 8 + 8 * 32;
  localparam logic [31:0] END_MARK = '1;

  typedef struct packed {
    logic [31:0]      start;
    logic [3:0]       count;
    logic [7:0]       valid;
    logic [0:7][31:0] words;
  } burst_t;

  // one burst a line, {start, count, valid, word 0 .. word 7}, in cycle order; word k goes out
  // in cycle start + k with valid bit k
  logic [ENTRY_W-1:0] bursts[DEPTH];
  int unsigned pointer;
  int unsigned word;
  burst_t current;

  // reload
  always @(posedge load) begin
    for (int i = 0; i < DEPTH; i++) bursts[i] = '1;
    $readmemh($sformatf("%s/tl%0d.hex", PATH, LINK), bursts);
    pointer = 0;
    word = 0;
  end

  initial begin
    for (int i = 0; i < DEPTH; i++) bursts[i] = '1;
    pointer = 0;
    word = 0;
    tl_data = '0;
    tl_valid = 1'b0;
  end

  // playback
  always @(posedge clk) begin
    tl_valid <= 1'b0;
    tl_data  <= '0;
    if (pointer < DEPTH) begin
      current = burst_t'(bursts[pointer]);
      if (current.start != END_MARK) begin
        if (next_cycle > current.start + word) begin
          $error("link %0d: burst at cycle %0d loaded too late", LINK, current.start);
          pointer = pointer + 1;
          word = 0;
        end else if (next_cycle == current.start + word) begin
          tl_data  <= current.words[word];
          tl_valid <= current.valid[word];
          if (word + 1 >= current.count) begin
            pointer = pointer + 1;
            word = 0;
          end else begin
            word = word + 1;
          end
        end
      end
    end
  end

endmodule
