// Symbol block: LANES symbols of both polarizations with SPS samples each, oldest in lane 0
interface scv_sym_if #(
    parameter int LANES = 65,
    parameter int SPS = 1,
    parameter int W = scv_pkg::SYM_W
);
  import scv_pkg::*;

  logic valid;
  logic [TAG_W-1:0] tag;
  logic [POLS-1:0][LANES-1:0][SPS-1:0][IQ-1:0][W-1:0] data;
  scv_flags_t [POLS-1:0][LANES-1:0] flags;
  logic [POLS-1:0][LANES-1:0][PHASE_W-1:0] phase;
  logic [POLS-1:0][LANES-1:0][1:0] decision;

  modport source(
      output valid,
      output tag,
      output data,
      output flags,
      output phase,
      output decision
  );
  modport sink(
      input valid,
      input tag,
      input data,
      input flags,
      input phase,
      input decision
  );
  modport monitor(
      input valid,
      input tag,
      input data,
      input flags,
      input phase,
      input decision
  );
endinterface
