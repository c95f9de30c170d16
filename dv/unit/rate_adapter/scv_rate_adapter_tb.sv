// Flat-port wrapper of scv_rate_adapter for the unit testbench
module scv_rate_adapter_tb
  import scv_pkg::*;
#(
    parameter int ADC_PAR = 16
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [ADC_LANES-1:0][ADC_PAR-1:0][SAMPLE_W-1:0] in_data,
    input logic [ADC_LANES-1:0][ADC_PAR-1:0] in_sat,
    input logic [7:0] agc_target,
    input logic hold,
    input logic cold_start,
    input logic agc_run,
    input logic warm_start,
    input logic snapshot,
    input logic promote,
    input logic [1:0] rate,
    input logic [POWER_W-1:0] los_threshold,
    output logic out_valid,
    output logic [ADC_LANES-1:0][ADC_PAR-1:0][SAMPLE_W-1:0] out_data,
    output logic [ADC_LANES-1:0][ADC_PAR-1:0] out_sat,
    output logic [ADC_PAR-1:0] out_low_power,
    output logic power_valid,
    output logic [POWER_W-1:0] power,
    output logic [15:0] agc_gain,
    output logic agc_settled
);

  scv_sample_if #(
      .PAR(ADC_PAR),
      .W  (SAMPLE_W)
  ) samples_in ();
  scv_sample_if #(
      .PAR(ADC_PAR),
      .W  (SAMPLE_W)
  ) samples_out ();
  scv_ctrl_if control ();

  assign samples_in.valid = in_valid;
  assign samples_in.data = in_data;
  assign samples_in.sat = in_sat;
  assign samples_in.low_power = '0;

  always_comb begin
    control.cfg = CFG_DEFAULT;
    control.cfg.agc_target = agc_target;
    control.ctrl = '0;
    control.ctrl.hold = hold;
    control.ctrl.cold_start = cold_start;
    control.ctrl.agc_run = agc_run;
    control.ctrl.warm_start = warm_start;
    control.ctrl.snapshot = snapshot;
    control.ctrl.promote = promote;
    control.cfg.rate = scv_rate_e'(rate);
    control.ctrl.los_threshold = los_threshold;
  end

  scv_rate_adapter #(
      .ADC_PAR(ADC_PAR)
  ) u_rate_adapter (
      .clk(clk),
      .rst_n(rst_n),
      .in(samples_in.sink),
      .out(samples_out.source),
      .control(control.rate_adapter)
  );

  assign out_valid = samples_out.valid;
  assign out_data = samples_out.data;
  assign out_sat = samples_out.sat;
  assign out_low_power = samples_out.low_power;
  assign power_valid = control.power_valid;
  assign power = control.power;
  assign agc_gain = control.agc_gain;
  assign agc_settled = control.agc_settled;

endmodule
