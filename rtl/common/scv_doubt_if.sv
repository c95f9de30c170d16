// Doubt flags of every symbol of a block, from the phase estimator to the frame unit
interface scv_doubt_if #(
    parameter int LANES = 65
);
  import scv_pkg::*;

  logic [POLS-1:0][LANES-1:0] step;
  logic [POLS-1:0][LANES-1:0] excursion;

  modport source(output step, output excursion);
  modport sink(input step, input excursion);
endinterface
