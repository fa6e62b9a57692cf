module gt_ldq_select_chk
  import gt_pkg::*;
#(
    parameter int unsigned BUFFER_BEATS = LDQ_BUFFER_BEATS
) (
    input logic                         clk,
    input logic                         rst_n,
    input gt_ldq_cfg_t                  csr_ldq_cfg,
    input logic                         csr_ldq_cfg_write,
    input logic                         tap_valid_q,
    input logic                         tap_header_q,
    // only the type, status and length fields of a header are read
    // verilator lint_off UNUSEDSIGNAL
    input logic        [    BEAT_W-1:0] tap_data_q,
    // verilator lint_on UNUSEDSIGNAL
    input logic                         admit_writer_keep,
    input logic        [LDQ_FILL_W-1:0] ldq_csr_fill,
    input logic                         ldq_csr_copied,
    input logic                         ldq_csr_dropped
);

  localparam int unsigned NeedW = FRAG_LEN_W + 2;
  localparam int unsigned CountW = LDQ_PRESCALE_W + 1;

  // the first edge can come at time zero, before the inputs are driven
  bit started_q;
  always_ff @(posedge clk) started_q <= 1'b1;

  logic                      decide;
  logic [               2:0] kind;
  logic                      calibration;
  logic [    FRAG_LEN_W-1:0] length;
  logic                      physics;
  logic                      kind_on;
  logic                      selected;
  logic [         NeedW-1:0] need;
  logic                      fits;
  logic [LDQ_PRESCALE_W-1:0] period;
  logic [LDQ_PRESCALE_W-1:0] normals;
  logic [LDQ_PRESCALE_W-1:0] normals_q;

  assign decide = tap_valid_q && tap_header_q;

  // header fields
  // verilator lint_off UNUSEDSIGNAL
  gt_frag_header_t header;  // type, length and calibration bit only
  // verilator lint_on UNUSEDSIGNAL

  assign header = tap_data_q;
  assign kind = header.event_type;
  assign calibration = header.status.calibration;
  assign length = header.length;
  assign physics = kind == 3'(EVENT_NORMAL) && !calibration;

  // Physics normal headers since reset or the last settings write, counted
  // modulo the prescale. The write of a cycle counts before its header.
  assign period = csr_ldq_cfg.prescale == '0 ? LDQ_PRESCALE_W'(1) : csr_ldq_cfg.prescale;
  assign normals = csr_ldq_cfg_write ? '0 : normals_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      normals_q <= '0;
    end else if (decide && physics) begin
      normals_q <= CountW'(normals) + 1'b1 == CountW'(period) ? '0 : normals + 1'b1;
    end else if (csr_ldq_cfg_write) begin
      normals_q <= '0;
    end
  end

  // selection by kind
  always_comb begin
    if (calibration) begin
      kind_on = csr_ldq_cfg.select.calibration;
    end else if (kind == 3'(EVENT_NORMAL)) begin
      kind_on = csr_ldq_cfg.select.normal && normals == '0;
    end else if (kind == 3'(EVENT_EMPTY)) begin
      kind_on = csr_ldq_cfg.select.empty;
    end else if (kind == 3'(EVENT_REJECTED)) begin
      kind_on = csr_ldq_cfg.select.rejected;
    end else if (kind == 3'(EVENT_LOST)) begin
      kind_on = csr_ldq_cfg.select.lost;
    end else begin
      kind_on = csr_ldq_cfg.select.flushed;
    end
  end

  assign selected = decide && csr_ldq_cfg.enable && kind <= 3'(EVENT_FLUSHED) && kind_on;

  // room for the even number of beats that the length rounds up to
  assign need = NeedW'(length) + NeedW'(length[0]);
  assign fits = NeedW'(ldq_csr_fill) + need <= NeedW'(BUFFER_BEATS);

  admit_select_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide |-> admit_writer_keep == (selected && fits))
  else $error("header copied or not against its selection and the room left");

  // counter events of the decision in the cycle before
  logic selected_q;
  logic admitted_q;
  logic dropped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      selected_q <= 1'b0;
      admitted_q <= 1'b0;
      dropped_q  <= 1'b0;
    end else begin
      selected_q <= selected;
      admitted_q <= selected && fits;
      dropped_q  <= selected && !fits;
    end
  end

  copied_event_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> ldq_csr_copied == admitted_q)
  else $error("copied pulse without an admitted fragment, or missing");

  dropped_event_a :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> ldq_csr_dropped == dropped_q)
  else $error("dropped pulse without a selected fragment that does not fit, or missing");

  selected_events_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q |-> (ldq_csr_copied || ldq_csr_dropped) == selected_q
      && !(ldq_csr_copied && ldq_csr_dropped))
  else $error("copied and dropped pulses differ from the selected headers");

endmodule

bind gt_ldq gt_ldq_select_chk #(
    .BUFFER_BEATS(BUFFER_BEATS)
) u_gt_ldq_select_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .csr_ldq_cfg      (csr_ldq_cfg),
    .csr_ldq_cfg_write(csr_ldq_cfg_write),
    .tap_valid_q      (tap_valid_q),
    .tap_header_q     (tap_header_q),
    .tap_data_q       (tap_data_q),
    .admit_writer_keep(admit_writer_keep),
    .ldq_csr_fill     (ldq_csr_fill),
    .ldq_csr_copied   (ldq_csr_copied),
    .ldq_csr_dropped  (ldq_csr_dropped)
);
