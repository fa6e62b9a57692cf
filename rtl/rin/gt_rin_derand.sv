module gt_rin_derand
  import gt_pkg::*;
  import gt_rin_pkg::*;
#(
    parameter int unsigned LINK_INDEX = 0
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // write of a kept channel
    input  logic                             zs_write_valid,
    input  gt_rin_write_t                    zs_write,
    // error injection
    input  gt_inject_t                       csr_inject,
    output logic                             rin_csr_inject_done,
    // block builder read, data two cycles after the grant
    input  logic                             evb_rin_rd_req,
    input  logic             [   SLOT_W-1:0] evb_rin_rd_slot,
    input  logic             [CHANNEL_W-1:0] evb_rin_rd_entry,
    output logic                             rin_evb_rd_gnt,
    output logic                             rin_evb_rd_valid,
    output gt_derand_entry_t                 rin_evb_rd_data,
    output logic                             rin_evb_rd_double,
    output logic                             derand_single,
    output logic                             derand_double
);

  logic                                 inject_match;
  logic                                 inject_used_q;
  logic                                 inject_now;
  logic             [DERAND_CODE_W-1:0] inject_mask;
  logic                                 inject_done_q;

  logic             [DERAND_CODE_W-1:0] write_code;
  logic                                 ram_ce;
  logic             [DERAND_ADDR_W-1:0] ram_addr;
  logic             [DERAND_CODE_W-1:0] ram_wdata;
  logic             [DERAND_CODE_W-1:0] ram_rdata;

  logic                                 read_s1;
  logic             [DERAND_DATA_W-1:0] read_data;
  logic                                 read_single;
  logic                                 read_double;

  logic                                 read_valid_s2;
  gt_derand_entry_t                     read_entry_s2;
  logic                                 read_single_s2;
  logic                                 read_double_s2;

  // the codeword select concerns the latency buffer only
  logic                                 unused_inject_word;
  assign unused_inject_word = ^csr_inject.word;

  // error injection on the next write, once per request
  assign inject_match = csr_inject.target == INJECT_DERAND &&
      csr_inject.link == LINK_W'(LINK_INDEX);
  assign inject_now = inject_match && !inject_used_q && zs_write_valid;

  always_comb begin
    inject_mask = '0;
    for (int unsigned index = 0; index < DERAND_CODE_W; index++) begin
      if (csr_inject.bit_a == INJECT_BIT_W'(index) || csr_inject.bit_b == INJECT_BIT_W'(index)) begin
        inject_mask[index] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_used_q <= 1'b0;
      inject_done_q <= 1'b0;
    end else begin
      inject_used_q <= inject_match && (inject_used_q || zs_write_valid);
      inject_done_q <= inject_now;
    end
  end

  // write and read share the port, the write wins
  gt_secded_enc #(
      .DATA_W(DERAND_DATA_W)
  ) u_enc (
      .data(zs_write.entry),
      .code(write_code)
  );

  assign rin_evb_rd_gnt = evb_rin_rd_req && !zs_write_valid;
  assign ram_ce = zs_write_valid || evb_rin_rd_req;
  assign ram_addr = zs_write_valid ? zs_write.addr : {evb_rin_rd_slot, evb_rin_rd_entry};
  assign ram_wdata = inject_now ? write_code ^ inject_mask : write_code;

  gt_ram_sp #(
      .WIDTH      (DERAND_CODE_W),
      .DEPTH      (DERAND_DEPTH),
      .MACRO_DEPTH(DERAND_MACRO_DEPTH),
      .MACRO_WIDTH(DERAND_MACRO_WIDTH)
  ) u_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (zs_write_valid),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // decode
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s1 <= 1'b0;
    end else begin
      read_s1 <= rin_evb_rd_gnt;
    end
  end

  gt_secded_dec #(
      .DATA_W(DERAND_DATA_W)
  ) u_dec (
      .code        (ram_rdata),
      .data        (read_data),
      .single_error(read_single),
      .double_error(read_double)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s2  <= 1'b0;
      read_single_s2 <= 1'b0;
      read_double_s2 <= 1'b0;
    end else begin
      read_valid_s2  <= read_s1;
      read_single_s2 <= read_s1 && read_single;
      read_double_s2 <= read_s1 && read_double;
    end
  end

  always_ff @(posedge clk) begin
    if (read_s1) begin
      read_entry_s2 <= read_data;
    end
  end

  assign rin_csr_inject_done = inject_done_q;
  assign rin_evb_rd_valid = read_valid_s2;
  assign rin_evb_rd_data = read_entry_s2;
  assign rin_evb_rd_double = read_double_s2;
  assign derand_single = read_single_s2;
  assign derand_double = read_double_s2;

endmodule
