// Formats and constants of timing recovery
package scv_timing_pkg;
  import scv_pkg::*;

  // Positions in samples with POS_FRAC fraction bits
  localparam int POS_FRAC = 20;
  localparam int POS_W = POS_FRAC + 4;
  localparam int STEP_W = POS_FRAC - 4;
  localparam int STEP_LIMIT = 2 ** (POS_FRAC - 7);
  localparam int MU_W = 8;
  localparam int POINT_W = MU_W + 2;

  // Interpolator window
  localparam int HISTORY = 4;
  localparam int TAP_SPAN = 7;
  localparam int SPS = 2;

  // Detector and loop
  localparam int TERM_SHIFT = 8;
  localparam int TERM_W = 12;
  localparam int ERROR_W = 22;
  localparam int ERROR_SCALE = 8;
  localparam int INTEG_GUARD = 8;
  localparam int INTEG_W = POS_FRAC - 7 + INTEG_GUARD + 2;
  localparam int LOCK_WINDOW = 32;
  localparam int LOCK_SYMBOLS = 256;
  localparam int LOCK_SHIFT = 4;

  typedef struct packed {
    logic [POLS-1:0][SPS-1:0][IQ-1:0][SAMPLE_W-1:0] data;
    logic [POLS-1:0] sat;
    logic [POLS-1:0] low_power;
  } scv_timing_symbol_t;

endpackage
