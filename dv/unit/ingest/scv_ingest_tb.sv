// Flat-port wrapper of scv_ingest for the unit testbench
module scv_ingest_tb
  import scv_pkg::*;
#(
    parameter int ADC_PAR = 16
) (
    input logic clk,
    input logic rst_n,
    input logic adc_valid,
    input logic [ADC_LANES-1:0][ADC_PAR-1:0][ADC_W-1:0] adc_data,
    input logic [ADC_LANES-1:0][3:0] skew_int,
    input logic [ADC_LANES-1:0][1:0] skew_frac,
    input logic hold,
    output logic out_valid,
    output logic [ADC_LANES-1:0][ADC_PAR-1:0][SAMPLE_W-1:0] out_data,
    output logic [ADC_LANES-1:0][ADC_PAR-1:0] out_sat,
    output logic [ADC_PAR-1:0] out_low_power,
    output logic [ADC_LANES-1:0][COUNT_W-1:0] clip_count,
    output logic clip_event
);

  scv_sample_if #(
      .PAR(ADC_PAR),
      .W  (SAMPLE_W)
  ) samples ();
  scv_ctrl_if control ();

  always_comb begin
    control.cfg = CFG_DEFAULT;
    control.cfg.skew_int = skew_int;
    control.cfg.skew_frac = skew_frac;
    control.ctrl = '0;
    control.ctrl.hold = hold;
  end

  scv_ingest #(
      .ADC_PAR(ADC_PAR)
  ) u_ingest (
      .clk(clk),
      .rst_n(rst_n),
      .adc_valid(adc_valid),
      .adc_data(adc_data),
      .out(samples.source),
      .control(control.ingest)
  );

  assign out_valid = samples.valid;
  assign out_data = samples.data;
  assign out_sat = samples.sat;
  assign out_low_power = samples.low_power;
  assign clip_count = control.clip_count;
  assign clip_event = control.clip_event;

endmodule
