module gt_srp_lookup
  import gt_pkg::*;
  import gt_srp_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic        [DEADLINE_W-1:0] csr_lookup_deadline,
    // classes of each aligned crossing, written in the cycle before its out words
    input  gt_classes_t                  class_lookup_rec,
    input  logic                         class_lookup_valid,
    // crossing due for its halo lookup
    output logic                         lookup_read,
    output gt_classes_t                  lookup_rec
);

  localparam int unsigned PtrW = XING_INDEX_W + 1;
  localparam int unsigned DueAgeW = SENT_TIME_W;

  // The ring is written one cycle before the out words leave, and the halo
  // rings are read one cycle after the lookup cycle, because the halo input
  // is registered. A crossing is therefore due 8 * deadline + 2 cycles after
  // its write.
  localparam logic [DueAgeW-1:0] DueSlack = DueAgeW'(2);

  gt_classes_t [XING_RING_DEPTH-1:0]                  ring_rec_q;
  logic        [XING_RING_DEPTH-1:0][SENT_TIME_W-1:0] ring_time_q;
  logic        [           PtrW-1:0]                  write_ptr_q;
  logic        [           PtrW-1:0]                  head_ptr_q;
  logic        [    SENT_TIME_W-1:0]                  time_q;
  logic        [        DueAgeW-1:0]                  due_age_q;
  logic        [    SENT_TIME_W-1:0]                  due_time_q;

  logic        [   XING_INDEX_W-1:0]                  write_index;
  logic        [   XING_INDEX_W-1:0]                  head_index;
  logic                                               ring_empty;
  logic        [        DueAgeW-1:0]                  head_age;
  logic        [        DueAgeW-1:0]                  due_age;
  logic        [     DEADLINE_W-1:0]                  deadline;
  logic                                               head_due;
  logic                                               head_late;

  // cycle count for the age of a crossing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_q <= '0;
    end else begin
      time_q <= time_q + 1'b1;
    end
  end

  // crossing ring
  assign write_index = write_ptr_q[XING_INDEX_W-1:0];
  assign head_index  = head_ptr_q[XING_INDEX_W-1:0];
  assign ring_empty  = write_ptr_q == head_ptr_q;

  always_ff @(posedge clk) begin
    if (class_lookup_valid) begin
      ring_rec_q[write_index]  <= class_lookup_rec;
      ring_time_q[write_index] <= time_q;
    end
  end

  // deadline, 0 acts as 1
  assign deadline = (csr_lookup_deadline == '0) ? DEADLINE_W'(1) : csr_lookup_deadline;
  assign due_age  = DueAgeW'({deadline, 3'b000}) + DueSlack;

  // The write time of a crossing due in the next cycle is prepared here, so
  // the due test is a plain compare behind the ring read. The age for the
  // late test uses the same registered deadline.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_age_q  <= '0;
      due_time_q <= '0;
    end else begin
      due_age_q  <= due_age;
      due_time_q <= time_q + 1'b1 - due_age;
    end
  end

  assign head_age  = time_q - ring_time_q[head_index];

  // A crossing whose lookup cycle has passed, after the deadline was
  // lowered, is dropped. It never gets flags, and its latency-buffer row
  // stays stale, so its readout is forced.
  assign head_due  = !ring_empty && ring_time_q[head_index] == due_time_q;
  assign head_late = !ring_empty && head_age > due_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      head_ptr_q  <= '0;
    end else begin
      if (class_lookup_valid) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (head_due || head_late) begin
        head_ptr_q <= head_ptr_q + 1'b1;
      end
    end
  end

  assign lookup_read = head_due;
  assign lookup_rec  = ring_rec_q[head_index];

endmodule
