module gt_halo_model
  import gt_pkg::*;
#(
    parameter int unsigned DEPTH = 8192,
    parameter string       PATH  = "stim"
) (
    input  logic                                         clk,
    input  logic                                         load,
    input  logic                                         flush,
    input  logic [              31:0]                    cycle,
    input  logic [NUM_HALO_PORTS-1:0]                    out_valid,
    input  logic [NUM_HALO_PORTS-1:0][      BUNCH_W-1:0] out_stamp,
    input  logic [NUM_HALO_PORTS-1:0][HALO_EDGE_MAX-1:0] out_edge,
    output logic [NUM_HALO_PORTS-1:0]                    in_valid,
    output logic [NUM_HALO_PORTS-1:0][      BUNCH_W-1:0] in_stamp,
    output logic [NUM_HALO_PORTS-1:0][HALO_EDGE_MAX-1:0] in_edge
);

  localparam int unsigned LATENESS_W = 16;

  typedef struct packed {
    logic                     send;
    logic [2:0]               spare;
    logic [BUNCH_W-1:0]       stamp_offset;
    logic [LATENESS_W-1:0]    lateness;
    logic [HALO_EDGE_MAX-1:0] edge_bits;
  } action_t;

  typedef action_t [0:NUM_HALO_PORTS-1] line_t;

  typedef struct {
    int unsigned              due;
    logic [BUNCH_W-1:0]       stamp;
    logic [HALO_EDGE_MAX-1:0] edge_bits;
    int unsigned              entry;
    int unsigned              reference;
  } word_t;

  // One line per word that the tile sends on its out ports, in order: an action per neighbour,
  // port n first. Each neighbour answers a tile word of cycle c with its own word in cycle
  // c + lateness, stamped with the tile's stamp plus the offset. A line of zeros sends nothing,
  // so the ports fall silent when the script ends or before one is loaded.
  line_t script[DEPTH];
  int unsigned pointer;
  word_t pending[NUM_HALO_PORTS][$];
  int log_file;

  task automatic clear();
    for (int i = 0; i < DEPTH; i++) script[i] = '0;
    for (int port = 0; port < NUM_HALO_PORTS; port++) pending[port].delete();
    pointer = 0;
  endtask

  // a reload restarts the script at the tile's next word
  always @(posedge load) begin
    clear();
    $readmemh($sformatf("%s/halo.hex", PATH), script);
  end

  initial begin
    clear();
    log_file = $fopen("halo.txt", "w");
    in_valid = '0;
    in_stamp = '0;
    in_edge  = '0;
  end

  // words queued in due order, one per port and cycle
  task automatic enqueue(input int unsigned port, input word_t word);
    int position = pending[port].size();
    while (position > 0 && pending[port][position-1].due > word.due) position--;
    pending[port].insert(position, word);
  endtask

  always @(posedge clk) begin
    // tile words, logged and answered
    if (^out_valid === 1'bx) begin
      $fdisplay(log_file, "X %0d %b", cycle, out_valid);
    end else if (|out_valid) begin
      $fwrite(log_file, "O %0d %b", cycle, out_valid);
      for (int port = 0; port < NUM_HALO_PORTS; port++) begin
        $fwrite(log_file, " %h:%h", out_stamp[port], out_edge[port]);
      end
      $fwrite(log_file, "\n");

      if (pointer < DEPTH) begin
        for (int port = 0; port < NUM_HALO_PORTS; port++) begin
          automatic action_t action = script[pointer][port];
          if (action.send) begin
            enqueue(port,
                    '{
                        due: cycle + action.lateness,
                        stamp: out_stamp[port] + action.stamp_offset,
                        edge_bits: action.edge_bits,
                        entry: pointer,
                        reference: cycle
                    });
          end
        end
      end
      pointer = pointer + 1;
    end

    // neighbour words for the next cycle
    for (int port = 0; port < NUM_HALO_PORTS; port++) begin
      in_valid[port] <= 1'b0;
      in_stamp[port] <= '0;
      in_edge[port]  <= '0;
      if (pending[port].size() > 0 && pending[port][0].due <= cycle + 1) begin
        automatic word_t word = pending[port].pop_front();
        in_valid[port] <= 1'b1;
        in_stamp[port] <= word.stamp;
        in_edge[port]  <= word.edge_bits;
        $fdisplay(log_file, "I %0d %0d %h %h %0d %0d", cycle + 1, port, word.stamp, word.edge_bits,
                  word.entry, word.reference);
      end
    end
  end

  always @(flush) $fflush(log_file);

  final $fclose(log_file);

endmodule
