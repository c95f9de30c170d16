// Shared widths, formats and latencies of the receive datapath
package scv_pkg;

  // Lanes and polarizations
  localparam int ADC_LANES = 4;
  localparam int LANE_XI = 0;
  localparam int LANE_XQ = 1;
  localparam int LANE_YI = 2;
  localparam int LANE_YQ = 3;
  localparam int POLS = 2;
  localparam int POL_X = 0;
  localparam int POL_Y = 1;
  localparam int IQ = 2;
  localparam int RE = 0;
  localparam int IM = 1;

  // Sample and symbol widths
  localparam int ADC_W = 8;
  localparam int SAMPLE_W = 10;
  localparam int SYM_W = 10;
  localparam int ERR_W = 10;
  localparam int PHASE_W = 10;
  localparam int LLR_W = 4;
  localparam int LLRS = 2;
  localparam int TAG_W = 8;
  localparam int POWER_W = 9;
  localparam int COUNT_W = 16;
  localparam int FREQ_W = 24;
  localparam int AGE_W = 24;
  localparam int SEED_W = 4;
  localparam int JONES_W = 12;

  // Equalizer and phase estimator geometry
  localparam int EQ_TAPS = 9;
  localparam int CPE_LAG = 8;
  localparam int CPE_HISTORY = 16;
  localparam int CPE_N_MIN = 2;
  localparam int CPE_N_MAX = 8;

  // Frame format
  localparam int FRAME_LEN = 4096;
  localparam int TRAIN_LEN = 64;
  localparam int PILOT_SPACING = 32;
  localparam int PILOTS = 126;
  localparam int PAYLOAD_LEN = 3906;

  // Frame unit delay line. A slip window opened at pilot 123 waits for the next training word and can
  // then mark pilot 122, which bounds interval 121, and the pilot chain runs 11 cycles behind the
  // unit's input.
  localparam int FRAME_SLIP_WINDOW = 4;
  localparam int FRAME_CHAIN_STAGE = 11;
  localparam int FRAME_DECIDE_SPAN = FRAME_LEN + TRAIN_LEN - 1
      - (TRAIN_LEN + PILOT_SPACING * (PILOTS - FRAME_SLIP_WINDOW - 1) + 1);

  // Delay line length in valid blocks for a symbol in any lane
  function automatic int frame_delay_blocks(input int lanes);
    return (lanes - 1 + FRAME_DECIDE_SPAN) / lanes + FRAME_CHAIN_STAGE;
  endfunction

  // Fixed unit latencies in cycles, input valid to output valid at full rate
  localparam int INGEST_LAT = 6;
  localparam int RATE_LAT = 13;
  localparam int PD_LAT = 10;
  localparam int FE_LAT = 8;
  localparam int CPE_LAT = 16;
  localparam int CPE_ERR_LAT = 24;
  localparam int DM_LAT = 6;
  localparam int FP_LAT = 4;
  localparam int TIMING_LAT = 10;
  localparam int TIMING_LOOP_LAT = 20;

  // Flags that travel with every sample or symbol
  typedef struct packed {
    logic burst;
    logic frame_last;
    logic frame_first;
    logic erased;
    logic payload;
    logic pilot;
    logic training;
    logic low_power;
    logic sat;
  } scv_flags_t;

  localparam int FLAGS_W = $bits(scv_flags_t);

  typedef enum logic [1:0] {
    RATE_FULL = 2'd0,
    RATE_HALF = 2'd1,
    RATE_QUARTER = 2'd2
  } scv_rate_e;

  typedef enum logic {
    MOD_QPSK = 1'b0,
    MOD_BPSK = 1'b1
  } scv_mod_e;

  // Configuration, shadow and active
  typedef struct packed {
    logic [4:0] doppler_window;
    scv_rate_e rate;
    scv_mod_e modulation;
    logic diff_decode;
    logic [3:0] cpe_n;
    logic [ADC_LANES-1:0][3:0] skew_int;
    logic [ADC_LANES-1:0][1:0] skew_frac;
    logic [7:0] agc_target;
    logic [3:0] timing_gain;
    logic [3:0] cma_step;
    logic [3:0] dd_step;
    logic [3:0] freq_gain;
    logic [5:0] los_drop;
    logic [5:0] los_rise;
    logic [POWER_W-1:0] los_floor;
    logic [7:0] los_blocks;
    logic [5:0] los_return;
    logic [3:0] frame_miss_limit;
    logic [3:0] slip_rate_window;
    logic [7:0] slip_rate_limit;
    logic [7:0] bpsk_gate;
  } scv_cfg_t;

  localparam scv_cfg_t CFG_DEFAULT = '{
    doppler_window: 5'd22,
    rate: RATE_FULL,
    modulation: MOD_QPSK,
    diff_decode: 1'b0,
    cpe_n: 4'd4,
    skew_int: '0,
    skew_frac: '0,
    agc_target: 8'd64,
    timing_gain: 4'd6,
    cma_step: 4'd8,
    dd_step: 4'd9,
    freq_gain: 4'd6,
    los_drop: 6'd16,
    los_rise: 6'd8,
    los_floor: 9'd64,
    los_blocks: 8'd16,
    los_return: 6'd16,
    frame_miss_limit: 4'd3,
    slip_rate_window: 4'd4,
    slip_rate_limit: 8'd8,
    bpsk_gate: 8'd64
  };

  // Loop gain normalization. The timing, CMA and DD errors all go with the square of the gain
  // target, so each of these loops adds k = round(log2(target^2 / 64^2)) to its shifts and keeps
  // its gain at target 64 within a factor of sqrt(2). The bounds are the first targets of each k.
  // Targets 0 and 1 both give -12.
  localparam int GAIN_SHIFT_W = 5;

  function automatic logic signed [GAIN_SHIFT_W-1:0] gain_shift(input logic [7:0] agc_target);
    if (agc_target >= 8'd216) return 5'sd4;
    if (agc_target >= 8'd153) return 5'sd3;
    if (agc_target >= 8'd108) return 5'sd2;
    if (agc_target >= 8'd77) return 5'sd1;
    if (agc_target >= 8'd54) return 5'sd0;
    if (agc_target >= 8'd39) return -5'sd1;
    if (agc_target >= 8'd27) return -5'sd2;
    if (agc_target >= 8'd20) return -5'sd3;
    if (agc_target >= 8'd14) return -5'sd4;
    if (agc_target >= 8'd10) return -5'sd5;
    if (agc_target >= 8'd7) return -5'sd6;
    if (agc_target >= 8'd5) return -5'sd7;
    if (agc_target >= 8'd4) return -5'sd8;
    if (agc_target >= 8'd3) return -5'sd9;
    if (agc_target >= 8'd2) return -5'sd10;
    return -5'sd12;
  endfunction

  // Legal loop settings. Any other TIMING_GAIN or CMA_STEP takes its loop out of what it tolerates at
  // some legal target, so both stay at their defaults.
  localparam int AGC_TARGET_MIN = 45;
  localparam int AGC_TARGET_MAX = 90;
  localparam int TIMING_GAIN_MIN = 6;
  localparam int TIMING_GAIN_MAX = 6;
  localparam int CMA_STEP_MIN = 8;
  localparam int CMA_STEP_MAX = 8;
  localparam int DD_STEP_MIN = 8;
  localparam int DD_STEP_MAX = 10;
  localparam int FREQ_GAIN_MIN = 4;
  localparam int FREQ_GAIN_MAX = 8;
  localparam int BPSK_GATE_MIN = 32;
  localparam int BPSK_GATE_MAX = 64;

  // Link supervisor states
  typedef enum logic [3:0] {
    LINK_RESET = 4'd0,
    LINK_AGC = 4'd1,
    LINK_TIMING = 4'd2,
    LINK_CMA = 4'd3,
    LINK_FFT = 4'd4,
    LINK_FREQ = 4'd5,
    LINK_DD = 4'd6,
    LINK_FRAME = 4'd7,
    LINK_LOCKED = 4'd8,
    LINK_FADE = 4'd9,
    LINK_MODE = 4'd10
  } scv_link_e;

  // Loop control from the supervisor, level signals unless named as pulses
  typedef struct packed {
    logic hold;
    logic cold_start;
    logic warm_start;
    logic agc_run;
    logic timing_run;
    logic eq_run;
    logic eq_dd;
    logic eq_reseed;
    logic [SEED_W-1:0] eq_seed;
    logic snapshot;
    logic promote;
    logic [AGE_W-1:0] saved_age;
    logic fft_start;
    logic freq_run;
    logic frame_run;
    logic frame_warm;
    logic [POWER_W-1:0] los_threshold;
  } scv_ctrl_t;

  // Interrupt causes, one status bit each
  typedef enum int {
    IRQ_LOCK = 0,
    IRQ_LOCK_LOST = 1,
    IRQ_FADE = 2,
    IRQ_SIGNAL_BACK = 3,
    IRQ_SLIP = 4,
    IRQ_RESEED = 5,
    IRQ_COLD_START = 6,
    IRQ_COMMIT_DONE = 7,
    IRQ_CLIP = 8,
    IRQ_LOG_OVERFLOW = 9,
    IRQ_SLIP_RATE = 10
  } scv_irq_e;

  localparam int IRQ_W = 11;

  // Status that the register block reads from the datapath
  typedef struct packed {
    scv_link_e link_state;
    logic frame_locked;
    logic fade;
    logic [ADC_LANES-1:0][COUNT_W-1:0] clip_count;
    logic [POWER_W-1:0] power;
    logic [15:0] agc_gain;
    logic [FREQ_W-1:0] freq_offset;
    logic [FREQ_W-1:0] doppler_rate;
    logic [FREQ_W-1:0] coarse_freq;
    logic [POLS-1:0][15:0] noise_var;
    logic [POLS-1:0][COUNT_W-1:0] pilot_errors;
    logic [POLS-1:0][COUNT_W-1:0] pilot_count;
    logic [POLS-1:0][15:0] signal_amplitude;
    logic [COUNT_W-1:0] slip_count;
    logic [COUNT_W-1:0] frame_count;
    logic [1:0] quadrant_x;
    logic [1:0] quadrant_y;
    logic pol_swap;
    logic [POLS-1:0][15:0] snr;
    logic [POLS-1:0][15:0] pilot_ber;
    logic [31:0] timestamp;
    logic jones_valid;
    logic [7:0] jones_count;
    logic [POLS-1:0][POLS-1:0][IQ-1:0][JONES_W-1:0] jones;
  } scv_status_t;

  // Quadrant labels: Gray b1 b0, b1 set for a negative I, b0 for a negative Q
  function automatic logic [1:0] gray_to_quadrant(input logic [1:0] label);
    case (label)
      2'b00: return 2'd0;
      2'b10: return 2'd1;
      2'b11: return 2'd2;
      default: return 2'd3;
    endcase
  endfunction

  function automatic logic [1:0] quadrant_to_gray(input logic [1:0] quadrant);
    case (quadrant)
      2'd0: return 2'b00;
      2'd1: return 2'b10;
      2'd2: return 2'b11;
      default: return 2'b01;
    endcase
  endfunction

endpackage
