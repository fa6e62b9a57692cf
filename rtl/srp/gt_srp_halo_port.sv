module gt_srp_halo_port
  import gt_pkg::*;
  import gt_srp_pkg::*;
#(
    parameter int unsigned EDGE_W = HALO_EDGE_NS
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // neighbour word, taken whenever valid is high
    input  logic                                halo_port_valid,
    input  logic             [     BUNCH_W-1:0] halo_port_stamp,
    input  logic             [      EDGE_W-1:0] halo_port_edge,
    // newest out word of the tile
    input  gt_srp_halo_ref_t                    class_port_ref,
    // lookup of one aligned crossing, answered in the same cycle
    input  logic                                lookup_port_read,
    input  logic             [     BUNCH_W-1:0] lookup_port_bunch,
    input  logic             [HALO_INDEX_W-1:0] lookup_port_index,
    output logic                                port_lookup_on_time,
    output logic             [      EDGE_W-1:0] port_lookup_edge
);

  logic                                    in_valid_q;
  logic [        BUNCH_W-1:0]              in_stamp_q;
  logic [         EDGE_W-1:0]              in_edge_q;

  logic [HALO_RING_DEPTH-1:0]              ring_full_q;
  logic [HALO_RING_DEPTH-1:0]              ring_seen_q;
  logic [HALO_RING_DEPTH-1:0][BUNCH_W-1:0] ring_stamp_q;
  logic [HALO_RING_DEPTH-1:0][ EDGE_W-1:0] ring_edge_q;

  logic [   HALO_INDEX_W-1:0]              write_index;
  logic [   HALO_INDEX_W-1:0]              read_index;
  logic                                    read_hit;

  // input register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= halo_port_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (halo_port_valid) begin
      in_stamp_q <= halo_port_stamp;
      in_edge_q  <= halo_port_edge;
    end
  end

  // The ring follows the crossing count, which runs on across the orbit
  // wrap. A stamp takes the count of the crossing nearest to the newest out
  // word, so the last bunches of an orbit and the first of the next never
  // share an entry, whatever the orbit length.
  always_comb begin
    write_index = in_stamp_q[HALO_INDEX_W-1:0] + class_port_ref.offset;
    if ((BUNCH_W + 1)'(in_stamp_q) >= class_port_ref.upper) begin
      write_index = write_index - class_port_ref.orbit_mod;
    end else if (in_stamp_q < class_port_ref.lower) begin
      write_index = write_index + class_port_ref.orbit_mod;
    end
  end

  assign read_index = lookup_port_index;

  always_ff @(posedge clk) begin
    if (in_valid_q) begin
      ring_stamp_q[write_index] <= in_stamp_q;
      ring_edge_q[write_index]  <= in_edge_q;
    end
  end

  // A word is emptied by the lookup that uses it, or else by the second
  // lookup of its entry after it arrived. No word is looked at more than
  // about 32 crossings after it arrived, so a port that stops sending is not
  // taken as on time one orbit later. A word written in the lookup cycle is
  // kept.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_full_q <= '0;
      ring_seen_q <= '0;
    end else begin
      for (int unsigned i = 0; i < HALO_RING_DEPTH; i++) begin
        if (in_valid_q && write_index == HALO_INDEX_W'(i)) begin
          ring_full_q[i] <= 1'b1;
          ring_seen_q[i] <= 1'b0;
        end else if (lookup_port_read && read_index == HALO_INDEX_W'(i) && ring_full_q[i]) begin
          ring_full_q[i] <= !(read_hit || ring_seen_q[i]);
          ring_seen_q[i] <= 1'b1;
        end
      end
    end
  end

  // lookup
  assign read_hit = ring_full_q[read_index] && ring_stamp_q[read_index] == lookup_port_bunch;

  assign port_lookup_on_time = read_hit;
  assign port_lookup_edge = {EDGE_W{read_hit}} & ring_edge_q[read_index];

endmodule
