// Formats and fixed latencies of the frequency estimator
package scv_freq_pkg;

  import scv_pkg::*;
  import scv_freq_table_pkg::*;

  // NCO phase and frequency, unsigned and signed fractions of a turn
  localparam int NCO_W = 24;
  localparam int LOOP_W = 48;
  localparam int RATE_W = 44;
  localparam int RATE_READ_SHIFT = 8;

  // Derotator phasor
  localparam int QUARTER_W = 8;
  localparam int COEF_FRAC = 11;
  localparam int COEF_W = COEF_FRAC + 1;
  localparam int COEF_SUM_W = COEF_W + 1;
  localparam int PRODUCT_W = SYM_W + COEF_SUM_W + 1;

  // Fine estimator
  localparam int MAG_W = SYM_W;
  localparam int MANTISSA_W = 4;
  localparam int ANGLE_W = 8;
  localparam int POWER_ANGLE_W = ANGLE_W + 1;
  localparam int DEROTATED_W = 13;
  localparam int ZETA_W = 13;
  localparam int USE_COUNT_W = 8;
  localparam int SUM_W = ZETA_W + USE_COUNT_W;
  localparam int RECIP_W = 17;
  localparam int ERROR_W = 30;
  localparam int TREE_STAGES = 4;
  localparam int TREE_RADIX = 4;

  // Loop
  localparam int GAIN_MIN = 4;
  localparam int ERROR_TO_LOOP = 20;
  localparam int LOCK_W = 18;
  localparam int LOCK_ERROR_SHIFT = 12;
  localparam int LOCK_AVERAGE_SHIFT = 6;
  localparam int LOCK_THRESHOLD = 1024;
  localparam int UNLOCK_THRESHOLD = 4096;
  localparam int LOCK_COUNT = 64;
  localparam int LOCK_COUNT_W = 7;

  // Coarse estimate
  localparam int COARSE_SAMPLE_W = 7;
  localparam int COARSE_SAMPLE_SHIFT = 3;
  localparam int COARSE_SAMPLE_MAX = 63;
  localparam int COARSE_SUM_W = COARSE_SAMPLE_W + 1;
  localparam int COARSE_TERM_W = 14;
  localparam int COARSE_RADIX4_LEVELS = 3;
  localparam int COARSE_WINDOW_W = 10;
  localparam int COARSE_ACC_W = 32;
  localparam int COARSE_NORM_W = 16;
  localparam int COARSE_SHIFT_W = 5;
  localparam int CORDIC_W = 19;
  localparam int CORDIC_ANGLE_W = 20;
  localparam int CORDIC_STEPS = 14;
  localparam int COARSE_POST_STAGES = CORDIC_STEPS + 4;

  // FFT search
  localparam int FFT_POINTS = 256;
  localparam int FFT_STAGES = 8;
  localparam int FFT_CAPTURES = 3;
  localparam int FFT_TRANSFORMS = POLS * FFT_CAPTURES;
  localparam int FFT_STREAM = FFT_TRANSFORMS * FFT_POINTS;
  localparam int FFT_CODE_W = POWER_ANGLE_W + 1;
  localparam int FFT_IN_W = 8;
  localparam int FFT_IN_SHIFT = COEF_W - FFT_IN_W;
  localparam int FFT_OUT_W = 17;
  localparam int FFT_POWER_SHIFT = 4;
  localparam int FFT_POWER_W = 24;
  localparam int FFT_SUM_W = 27;
  localparam int FFT_RUN_W = 11;
  localparam int FFT_TWIDDLE_LAT = 5;

  // Stream counter values: first FFT input, first output, peak known, load
  localparam int FFT_READ_LAT = 3;
  localparam int FFT_PIPE_LAT = 291;
  localparam int FFT_OUT_FIRST = FFT_READ_LAT + FFT_PIPE_LAT;
  localparam int FFT_PEAK_COUNT = FFT_OUT_FIRST + FFT_STREAM + 3;
  localparam int FFT_LOAD_COUNT = FFT_PEAK_COUNT + 3;

  // Alias step of the power domain in freq_offset units, as a power of two
  localparam int FFT_ALIAS_QPSK = 22;
  localparam int FFT_ALIAS_BPSK = 23;
  localparam int FFT_BIN_QPSK = 14;
  localparam int FFT_BIN_BPSK = 15;

  // Warm start: 2.5 GHz at 30.72 GBd in freq_offset units, extrapolation at 2^-40 turn
  localparam int WARM_LIMIT = 1365333;
  localparam int WARM_RATE_LIMIT = 7;
  localparam int AVERAGE_SHIFT = 16;
  localparam int AVERAGE_W = FREQ_W + AVERAGE_SHIFT;
  localparam int WARM_SHIFT = 8;
  localparam int WARM_HALF_W = 12;
  localparam int WARM_PRODUCT_W = 48;
  localparam int WARM_SUM_W = 49;
  localparam int WARM_STEPS = 6;

  // Doppler-rate readout: window of 2^k cycles, slope in 2^-48 turn per symbol per cycle
  localparam int DOPPLER_WINDOW_MIN = 13;
  localparam int DOPPLER_WINDOW_MAX = 26;
  localparam int DOPPLER_WINDOW_W = 5;
  localparam int DOPPLER_SHIFT_W = 5;
  localparam int DOPPLER_TERM_W = FREQ_W + 1;
  localparam int DOPPLER_SUM_W = FREQ_W + DOPPLER_WINDOW_MAX;

  // Input to output, in cycles
  localparam int DEROTATOR_LAT = 8;

  // Cadence of valid blocks as a power of two
  function automatic logic [1:0] cadence_log2(input scv_rate_e rate);
    case (rate)
      RATE_HALF: return 2'd1;
      RATE_QUARTER: return 2'd2;
      default: return 2'd0;
    endcase
  endfunction

  // cos and sin of a 10-bit phase from the quarter-turn table
  function automatic logic [1:0][COEF_W-1:0] rotator_phasor(input logic [PHASE_W-1:0] phase);
    logic [2*COEF_FRAC-1:0] entry;
    logic signed [COEF_W-1:0] table_cos;
    logic signed [COEF_W-1:0] table_sin;
    entry = ROTATOR_TABLE[phase[QUARTER_W-1:0]];
    table_cos = COEF_W'(entry[2*COEF_FRAC-1-:COEF_FRAC]);
    table_sin = COEF_W'(entry[COEF_FRAC-1:0]);
    case (phase[PHASE_W-1-:2])
      2'd0: return {table_sin, table_cos};
      2'd1: return {table_cos, -table_sin};
      2'd2: return {-table_sin, -table_cos};
      default: return {-table_cos, table_sin};
    endcase
  endfunction

endpackage
