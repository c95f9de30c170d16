// Flat-port wrapper of scv_timing_recovery for the cocotb testbench
module scv_timing_recovery_tb
  import scv_pkg::*;
#(
    parameter int ADC_PAR = 16,
    localparam int LANES = ADC_PAR / 2 + 1,
    localparam int SPS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [ADC_LANES-1:0][ADC_PAR-1:0][SAMPLE_W-1:0] in_data,
    input logic [ADC_LANES-1:0][ADC_PAR-1:0] in_sat,
    input logic [ADC_PAR-1:0] in_low_power,
    input logic [3:0] timing_gain,
    input logic [7:0] agc_target,
    input logic [1:0] rate,
    input logic timing_run,
    input logic hold,
    input logic cold_start,
    input logic warm_start,
    input logic snapshot,
    input logic promote,
    output logic out_valid,
    output logic [TAG_W-1:0] out_tag,
    output logic [POLS-1:0][LANES-1:0][SPS-1:0][IQ-1:0][SAMPLE_W-1:0] out_data,
    output logic [POLS-1:0][LANES-1:0][FLAGS_W-1:0] out_flags,
    output logic out_extra_zero,
    output logic timing_locked,
    output logic signed [scv_timing_pkg::STEP_W-1:0] step
);

  scv_sample_if #(
      .PAR(ADC_PAR),
      .W  (SAMPLE_W)
  ) sample_in ();
  scv_sym_if #(
      .LANES(LANES),
      .SPS(SPS),
      .W(SAMPLE_W)
  ) symbol_out ();
  scv_ctrl_if control ();

  assign sample_in.valid = in_valid;
  assign sample_in.data = in_data;
  assign sample_in.sat = in_sat;
  assign sample_in.low_power = in_low_power;

  always_comb begin
    control.cfg = CFG_DEFAULT;
    control.cfg.timing_gain = timing_gain;
    control.cfg.agc_target = agc_target;
    control.cfg.rate = scv_rate_e'(rate);
    control.ctrl = '0;
    control.ctrl.timing_run = timing_run;
    control.ctrl.hold = hold;
    control.ctrl.cold_start = cold_start;
    control.ctrl.warm_start = warm_start;
    control.ctrl.snapshot = snapshot;
    control.ctrl.promote = promote;
  end

  scv_timing_recovery #(
      .ADC_PAR(ADC_PAR)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in(sample_in.sink),
      .out(symbol_out.source),
      .control(control.timing)
  );

  assign out_valid = symbol_out.valid;
  assign out_tag = symbol_out.tag;
  assign out_data = symbol_out.data;
  assign out_flags = symbol_out.flags;
  assign out_extra_zero = (symbol_out.phase == '0) && (symbol_out.decision == '0);
  assign timing_locked = control.timing_locked;

  // The loop's NCO step comes out as a port, so that the bench can read it on a netlist too
  assign step = dut.step;

endmodule
