// Rate adapter between ingest and timing recovery. The half-band decimators of the /2 and /4
// modes belong between the input and the power estimate, and this release connects that point
// straight through. The power of every valid block is measured before gain, drives the log-domain
// gain control, and flags the block as low power, and the block is delayed to leave with its flag.
module scv_rate_adapter
  import scv_pkg::*;
  import scv_rate_adapter_pkg::*;
#(
    parameter int ADC_PAR = 128
) (
    input logic clk,
    input logic rst_n,
    scv_sample_if.sink in,
    scv_sample_if.source out,
    scv_ctrl_if.rate_adapter control
);

  localparam int RATE_LATENCY = 12;
  localparam int GAIN_DELAY = RATE_LATENCY - 2;

  // Decimator insertion point, full rate only in this release
  logic block_valid;
  logic [ADC_LANES-1:0][ADC_PAR-1:0][SAMPLE_W-1:0] block_data;
  logic [ADC_LANES-1:0][ADC_PAR-1:0] block_sat;

  assign block_valid = in.valid && rst_n;
  assign block_data  = in.data;
  assign block_sat   = in.sat;

  // Power estimate
  logic low_power;

  scv_rate_adapter_power #(
      .ADC_PAR(ADC_PAR)
  ) u_power (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(block_valid),
      .in_data(block_data),
      .in_sat(block_sat),
      .los_threshold(control.ctrl.los_threshold),
      .power_valid(control.power_valid),
      .power_sat(control.power_sat),
      .power(control.power),
      .low_power(low_power)
  );

  // Gain control
  logic [GAIN_W-1:0] gain;

  scv_rate_adapter_agc u_agc (
      .clk(clk),
      .rst_n(rst_n),
      .power_valid(control.power_valid),
      .power(control.power),
      .agc_target(control.cfg.agc_target),
      .agc_run(control.ctrl.agc_run),
      .hold(control.ctrl.hold),
      .cold_start(control.ctrl.cold_start),
      .warm_start(control.ctrl.warm_start),
      .snapshot(control.ctrl.snapshot),
      .promote(control.ctrl.promote),
      .gain(gain),
      .settled(control.agc_settled)
  );

  assign control.agc_gain = gain;

  // Gain
  scv_rate_adapter_gain #(
      .ADC_PAR(ADC_PAR),
      .DELAY  (GAIN_DELAY)
  ) u_gain (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(block_valid),
      .in_data(block_data),
      .in_sat(block_sat),
      .gain(gain),
      .out_valid(out.valid),
      .out_data(out.data),
      .out_sat(out.sat)
  );

  assign out.low_power = {ADC_PAR{low_power}};

endmodule
