module gt_csr_apb
  import gt_csr_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    // APB4 slave
    input  logic                       psel,
    input  logic                       pwrite,
    input  logic          [ADDR_W-1:0] paddr,
    input  logic          [DATA_W-1:0] pwdata,
    input  logic          [STRB_W-1:0] pstrb,
    output logic          [DATA_W-1:0] prdata,
    output logic                       pready,
    output logic                       pslverr,
    // decode of the latched address by the register blocks
    output logic          [ADDR_W-1:0] apb_regs_addr,
    input  gt_csr_read_t               regs_apb_read,
    input  logic                       spy_apb_hit,
    input  logic          [DATA_W-1:0] spy_apb_rdata,
    // spy read launch and write request
    output logic                       apb_spy_read_start,
    output gt_csr_write_t              apb_regs_write
);

  typedef enum logic [1:0] {
    APB_IDLE   = 2'd0,
    APB_DECODE = 2'd1,
    APB_WAIT   = 2'd2,
    APB_READY  = 2'd3
  } apb_state_e;

  apb_state_e              state_q;
  apb_state_e              state_d;
  logic                    start;
  logic                    error_d;
  logic                    spy_read_d;
  logic                    write_q;
  logic                    error_q;
  logic       [ADDR_W-1:0] addr_q;
  logic       [DATA_W-1:0] wdata_q;
  logic       [DATA_W-1:0] wmask_q;
  logic       [DATA_W-1:0] rdata_q;
  logic                    rdata_load;
  logic       [DATA_W-1:0] rdata_d;

  // A transfer starts in its setup cycle and is decoded from the latched
  // address in the cycle after, so the input delay of paddr never meets the
  // read mux. An access phase seen in idle is a setup that fell in reset, and
  // it is started late. The access phase itself needs no check of penable,
  // because a started transfer always runs to its end.
  assign start = state_q == APB_IDLE && psel;

  // decode
  assign error_d = addr_q[1:0] != 2'b00 || !regs_apb_read.hit
      || (write_q && regs_apb_read.read_only);
  assign spy_read_d = spy_apb_hit && !write_q && !error_d;

  always_comb begin
    state_d = state_q;
    case (state_q)
      APB_IDLE: begin
        if (start) begin
          state_d = APB_DECODE;
        end
      end
      APB_DECODE: state_d = spy_read_d ? APB_WAIT : APB_READY;
      APB_WAIT:   state_d = APB_READY;
      default:    state_d = APB_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= APB_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // transfer attributes, latched at the start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= 1'b0;
      addr_q  <= '0;
      wdata_q <= '0;
      wmask_q <= '0;
    end else if (start) begin
      write_q <= pwrite;
      addr_q  <= paddr;
      wdata_q <= pwdata;
      for (int byte_index = 0; byte_index < STRB_W; byte_index++) begin
        wmask_q[8*byte_index+:8] <= {8{pstrb[byte_index]}};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= 1'b0;
    end else if (state_q == APB_DECODE) begin
      error_q <= error_d;
    end
  end

  assign apb_regs_addr = addr_q;
  assign apb_spy_read_start = state_q == APB_DECODE && !write_q && addr_q[1:0] == 2'b00;

  // read data, from the register blocks after the decode or from the spy after its wait
  always_comb begin
    rdata_load = 1'b0;
    rdata_d = '0;
    if (state_q == APB_DECODE) begin
      rdata_load = 1'b1;
      if (!write_q && !error_d) begin
        rdata_d = regs_apb_read.data;
      end
    end else if (state_q == APB_WAIT) begin
      rdata_load = 1'b1;
      rdata_d = spy_apb_rdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_q <= '0;
    end else if (rdata_load) begin
      rdata_q <= rdata_d;
    end
  end

  // completion
  assign pready = state_q == APB_READY;
  assign pslverr = pready && error_q;
  assign prdata = rdata_q;

  assign apb_regs_write.valid = pready && write_q && !error_q;
  assign apb_regs_write.addr = addr_q;
  assign apb_regs_write.data = wdata_q;
  assign apb_regs_write.mask = wmask_q;

endmodule
