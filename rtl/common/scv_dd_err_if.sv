// Decision-directed error returned from the phase estimator to the equalizer
interface scv_dd_err_if #(
    parameter int LANES = 65,
    parameter int W = scv_pkg::ERR_W
);
  import scv_pkg::*;

  logic valid;
  logic [TAG_W-1:0] tag;
  logic [POLS-1:0][LANES-1:0][IQ-1:0][W-1:0] err;
  logic [POLS-1:0][LANES-1:0] err_valid;

  modport source(output valid, output tag, output err, output err_valid);
  modport sink(input valid, input tag, input err, input err_valid);
endinterface
