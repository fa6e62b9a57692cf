module gt_csr_ldq
  import gt_pkg::*;
  import gt_regs_pkg::*;
  import gt_csr_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // register access
    input  logic          [    ADDR_W-1:0] apb_ldq_addr,
    output gt_csr_read_t                   ldq_apb_read,
    // verilator lint_off UNUSEDSIGNAL
    // both words act on any write, so the data and strobes are not read
    input  gt_csr_write_t                  apb_ldq_write,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                           ctrl_counter_clear,
    // local-DAQ unit
    input  logic          [LDQ_FILL_W-1:0] ldq_csr_fill,
    input  logic                           ldq_csr_copied,
    input  logic                           ldq_csr_dropped,
    output logic                           ldq_cfg_write,
    // interrupt event
    output logic                           ldq_status_drop
);

  logic                   cfg_write_q;
  logic                   status_write;
  logic [ LDQ_FILL_W-1:0] fill_q;
  logic [ LDQ_FILL_W-1:0] high_water_q;
  logic                   copied_q;
  logic                   dropped_q;
  logic [LDQ_COUNT_W-1:0] copied_count_q;
  logic [LDQ_COUNT_W-1:0] dropped_count_q;
  logic                   status_hit;
  logic                   copied_hit;
  logic                   dropped_hit;
  logic [     DATA_W-1:0] status_word;

  // Any completed write of LDQ_CFG is a write for the unit, whatever its
  // strobes, because the write restarts the prescale count.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_write_q <= 1'b0;
    end else begin
      cfg_write_q <= apb_ldq_write.valid && apb_ldq_write.addr == LDQ_CFG_ADDR;
    end
  end

  assign ldq_cfg_write = cfg_write_q;

  // events and fill, registered at the block edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q    <= '0;
      copied_q  <= 1'b0;
      dropped_q <= 1'b0;
    end else begin
      fill_q    <= ldq_csr_fill;
      copied_q  <= ldq_csr_copied;
      dropped_q <= ldq_csr_dropped;
    end
  end

  assign ldq_status_drop = dropped_q;

  // High-water mark. A write of any value clears it, and the fill of the
  // write cycle counts only from the next cycle on.
  assign status_write = apb_ldq_write.valid && apb_ldq_write.addr == LDQ_STATUS_ADDR;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_water_q <= '0;
    end else if (status_write) begin
      high_water_q <= '0;
    end else if (ldq_csr_fill > high_water_q) begin
      high_water_q <= ldq_csr_fill;
    end
  end

  // saturating counters, a clear wins over a count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copied_count_q <= '0;
    end else if (ctrl_counter_clear) begin
      copied_count_q <= '0;
    end else if (copied_q && copied_count_q != '1) begin
      copied_count_q <= copied_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_count_q <= '0;
    end else if (ctrl_counter_clear) begin
      dropped_count_q <= '0;
    end else if (dropped_q && dropped_count_q != '1) begin
      dropped_count_q <= dropped_count_q + 1'b1;
    end
  end

  // read decode
  always_comb begin
    status_word = '0;
    status_word[LDQ_STATUS_FILL_LSB+:LDQ_STATUS_FILL_W] = fill_q;
    status_word[LDQ_STATUS_HIGH_WATER_LSB+:LDQ_STATUS_HIGH_WATER_W] = high_water_q;
  end

  assign status_hit = apb_ldq_addr == LDQ_STATUS_ADDR;
  assign copied_hit = apb_ldq_addr == LDQ_COPIED_ADDR;
  assign dropped_hit = apb_ldq_addr == LDQ_DROPPED_ADDR;

  assign ldq_apb_read.hit = status_hit || copied_hit || dropped_hit;
  assign ldq_apb_read.read_only = copied_hit || dropped_hit;
  assign ldq_apb_read.data = (status_hit ? status_word : '0)
      | (copied_hit ? DATA_W'(copied_count_q) : '0)
      | (dropped_hit ? DATA_W'(dropped_count_q) : '0);

endmodule
