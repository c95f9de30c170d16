// Sample block: every ADC lane with PAR samples, oldest sample in index 0
interface scv_sample_if #(
    parameter int PAR = 128,
    parameter int W = scv_pkg::SAMPLE_W
);
  import scv_pkg::*;

  logic valid;
  logic [ADC_LANES-1:0][PAR-1:0][W-1:0] data;
  logic [ADC_LANES-1:0][PAR-1:0] sat;
  logic [PAR-1:0] low_power;

  modport source(output valid, output data, output sat, output low_power);
  modport sink(input valid, input data, input sat, input low_power);
  modport monitor(input valid, input data, input sat, input low_power);
endinterface
