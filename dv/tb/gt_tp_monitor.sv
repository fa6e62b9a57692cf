module gt_tp_monitor
  import gt_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  flush,
    input logic [          31:0] cycle,
    input logic                  fc_strobe,
    input logic                  tp_valid,
    input logic [ CAL_AMP_W-1:0] tp_amplitude,
    input logic [NUM_TOWERS-1:0] tp_tower_mask
);

  int pulse_file;
  int unsigned since_strobe = 0;
  int unsigned phase;
  logic [CAL_AMP_W-1:0] amplitude_seen = '0;
  logic [NUM_TOWERS-1:0] mask_seen = '0;

  initial pulse_file = $fopen("test_pulse.txt", "w");

  // cycles since the strobe at the ports, 0 in the strobe cycle
  assign phase = fc_strobe === 1'b1 ? 0 : since_strobe;

  // pulses with their phase, and every change of the held values
  always @(posedge clk) begin
    since_strobe <= phase + 1;
    if (tp_valid !== 1'b0 || $isunknown({tp_amplitude, tp_tower_mask})) begin
      $fdisplay(pulse_file, "%0d %s %0d %h %h", cycle, tp_valid === 1'b1 ? "V" : "X", phase,
                tp_amplitude, tp_tower_mask);
    end else if (tp_amplitude !== amplitude_seen || tp_tower_mask !== mask_seen) begin
      $fdisplay(pulse_file, "%0d H %0d %h %h", cycle, phase, tp_amplitude, tp_tower_mask);
    end
    amplitude_seen <= tp_amplitude;
    mask_seen <= tp_tower_mask;
  end

  always @(negedge rst_n) $fdisplay(pulse_file, "%0d R", cycle);

  always @(flush) $fflush(pulse_file);

  final $fclose(pulse_file);

endmodule
