// Formats and fixed latencies of the frequency estimator
package scv_freq_pkg;

  import scv_pkg::*;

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

endpackage
