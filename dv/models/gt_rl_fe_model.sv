module gt_rl_fe_model #(
    parameter int unsigned LINK      = 0,
    parameter int unsigned MAX_WORDS = 96,
    parameter int unsigned DEPTH     = 1024,
    parameter string       PATH      = "stim",
    parameter string       PREFIX    = "rl"
) (
    input  logic               clk,
    input  logic               restart,
    input  logic        [ 1:0] load,
    input  logic        [31:0] next_cycle,
    output logic        [31:0] rl_data,
    output logic               rl_valid,
    output int unsigned        switches
);

  localparam int unsigned ENTRY_W = 32 + 8 + MAX_WORDS + 32 * MAX_WORDS;
  localparam logic [31:0] END_MARK = '1;

  typedef struct packed {
    logic [31:0]                start;
    logic [7:0]                 count;
    logic [MAX_WORDS-1:0]       valid;
    logic [0:MAX_WORDS-1][31:0] words;
  } burst_t;

  // Two banks of bursts, one line each: {start, count, valid, word 0 .. word MAX_WORDS-1}. Word k
  // goes out in cycle start + k with valid bit MAX_WORDS-1-k. The player moves to the other bank
  // when its own runs out, so the test refills a bank only after the player has left it.
  bit [ENTRY_W-1:0] banks[2][DEPTH];
  bit loaded[2];
  bit fetched;
  int unsigned bank;
  int unsigned pointer;
  int unsigned word;
  burst_t current;

  // read through one plain array, because Verilator loads no file into an indexed sub-array
  bit [ENTRY_W-1:0] file_lines[DEPTH];

  task automatic fill(input int unsigned which);
    for (int i = 0; i < DEPTH; i++) file_lines[i] = '1;
    $readmemh($sformatf("%s/%s%0d_%0d.hex", PATH, PREFIX, LINK, which), file_lines);
    for (int i = 0; i < DEPTH; i++) banks[which][i] = file_lines[i];
    loaded[which] = 1'b1;
    fetched = 1'b0;
  endtask

  always @(posedge load[0]) fill(0);
  always @(posedge load[1]) fill(1);

  task automatic clear();
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < DEPTH; i++) banks[b][i] = '1;
      loaded[b] = 1'b0;
    end
    bank = 0;
    pointer = 0;
    word = 0;
    switches = 0;
    fetched = 1'b0;
  endtask

  always @(posedge restart) clear();

  initial begin
    clear();
    rl_data = '0;
    rl_valid = 1'b0;
  end

  // the current burst is unpacked once, not every cycle
  task automatic fetch();
    if (pointer < DEPTH) current = burst_t'(banks[bank][pointer]);
    else current = '1;
    fetched = 1'b1;
  endtask

  task automatic advance();
    pointer = pointer + 1;
    word = 0;
    fetched = 1'b0;
  endtask

  always @(posedge clk) begin
    rl_valid <= 1'b0;
    rl_data  <= '0;
    if (!fetched) fetch();

    // bank change
    if (current.start == END_MARK && loaded[bank^1]) begin
      loaded[bank] = 1'b0;
      bank = bank ^ 1;
      pointer = 0;
      word = 0;
      switches = switches + 1;
      fetch();
    end

    // playback
    if (current.start != END_MARK) begin
      if (next_cycle > current.start + word) begin
        $error("%s%0d: burst at cycle %0d loaded too late", PREFIX, LINK, current.start);
        advance();
      end else if (next_cycle == current.start + word) begin
        rl_data  <= current.words[word];
        rl_valid <= current.valid[MAX_WORDS-1-word];
        if (word + 1 >= current.count) advance();
        else word = word + 1;
      end
    end
  end

endmodule
