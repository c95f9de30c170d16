// Formats, constants and lane tables of the polarization demultiplexer
package scv_pol_demux_pkg;
  import scv_pkg::*;

  // Filter geometry
  localparam int TAPS = EQ_TAPS;
  localparam int CENTER = EQ_TAPS / 2;
  localparam int FILTERS = POLS * POLS;
  localparam int LOOK_AHEAD = 2;
  localparam int HIST_SYMBOLS = 2 * LOOK_AHEAD;
  localparam int HIST_SAMPLES = 2 * HIST_SYMBOLS;
  localparam int REACH_BACK = LOOK_AHEAD + 1;
  localparam int REACH_SYMBOLS = REACH_BACK + LOOK_AHEAD + 1;
  localparam int OLDER_SYMBOLS = REACH_BACK - LOOK_AHEAD + 1;

  // Number formats
  localparam int SHORT_W = 12;
  localparam int LONG_W = 18;
  localparam int LONG_TO_SHORT = LONG_W - SHORT_W;
  localparam int COEF_SUM_W = SHORT_W + 1;
  localparam int DATA_SUM_W = SAMPLE_W + 1;
  localparam int FIR_PROD_W = SHORT_W + DATA_SUM_W;
  localparam int FIR_SUM_W = FIR_PROD_W + 5;
  localparam int OUT_SHIFT = SHORT_W - 3;
  localparam int ACC_W = 28;
  localparam int STEP_W = 4;

  // CMA radius squared and error scaling
  localparam int POWER_SQ_W = 2 * SYM_W;
  localparam int DEV_W = POWER_SQ_W + 1;
  localparam int CMA_RADIUS2 = 65536;
  localparam int CMA_ERR_SHIFT = 17;
  localparam int CMA_RAW_W = SYM_W + DEV_W;

  // Gradient periods and convergence rule
  localparam int PERIOD = 8;
  localparam int PERIOD_W = 3;
  localparam int CONV_PERIODS = 16;
  localparam int CONV_W = 5;
  localparam int CONV_LEVEL_SHIFT = 15;
  localparam int LANE_TREE_LEVELS = 3;

  // Detector windows
  localparam int DET_W = 2 * SHORT_W + 2;
  localparam int NORM_W = 2 * SHORT_W + 3;
  localparam int WINDOW_PERIODS = 16;
  localparam int WINDOW_COUNT_W = 4;
  localparam int WIN_W = ACC_W + 4;
  localparam int VERDICT_W = WIN_W + 4;
  localparam int PILOT_COUNT_W = 9;
  localparam int PILOT_MIN_EVENTS = 8;

  // DP-BPSK square-law term, gate and period values
  localparam int BPSK_DELAY = 2;
  localparam int BPSK_SCALE_SHIFT = 8;
  localparam int BPSK_ERR_SHIFT = 10;
  localparam int BPSK_T_W = 13;
  localparam int BPSK_P_W = 12;
  localparam int BPSK_H_W = 12;
  localparam int BPSK_V_W = 26;
  localparam int BPSK_Q_W = 23;
  localparam int BPSK_M_SUM_W = 32;
  localparam int BPSK_Q_SUM_W = 30;
  localparam int BPSK_E_W = 22;
  localparam int BPSK_LEAK_SHIFT = 3;
  localparam int BPSK_GAIN_MAX = 5;
  localparam int BPSK_STAT_LAT = 9;
  localparam int BPSK_GATE_W = BPSK_Q_SUM_W + 11;

  // Window buffer
  localparam int BUF_WORDS = 64;
  localparam int BUF_ADDR_W = 6;
  localparam int ISSUE_TO_READ = 4;
  localparam int WINDOW_W = POLS * TAPS * IQ * SAMPLE_W;
  localparam int SYMBOL_W = POLS * IQ * SYM_W;
  localparam int MAX_FACTOR = 4;

  // Rate modes as group combinations: (F=1, g=0), (F=2, g=0..1), (F=4, g=0..3)
  localparam int COMBOS = 7;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [1:0] factor_code;
    logic [1:0] group;
  } scv_pd_meta_t;

  localparam int META_W = $bits(scv_pd_meta_t);

  function automatic int factor_of_code(input int code);
    return (code == 2) ? 4 : (code == 1) ? 2 : 1;
  endfunction

  function automatic int combo_factor(input int combo);
    return (combo == 0) ? 1 : (combo < 3) ? 2 : 4;
  endfunction

  function automatic int combo_group(input int combo);
    return (combo == 0) ? 0 : (combo < 3) ? combo - 1 : combo - 3;
  endfunction

  // Lane of gradient slot m, evaluated at elaboration only
  function automatic int gradient_lane(input int lanes, input int grad_lanes, input int factor,
                                       input int slot);
    return (slot * lanes) / (factor * grad_lanes);
  endfunction

  function automatic logic [2:0] combo_index(input logic [1:0] factor_code,
                                             input logic [1:0] group);
    case (factor_code)
      2'd1: return 3'd1 + {2'b00, group[0]};
      2'd2: return 3'd3 + {1'b0, group};
      default: return 3'd0;
    endcase
  endfunction

  function automatic logic [1:0] rate_code(input scv_rate_e rate);
    case (rate)
      RATE_HALF: return 2'd1;
      RATE_QUARTER: return 2'd2;
      default: return 2'd0;
    endcase
  endfunction

  // Update shift of CMA or DD, normalized by the gain target
  function automatic logic [STEP_W-1:0] update_shift_of(input logic [STEP_W-1:0] step,
                                                        input logic [7:0] agc_target);
    logic signed [GAIN_SHIFT_W:0] shift;
    shift = (GAIN_SHIFT_W + 1)'(step) + (GAIN_SHIFT_W + 1)'(gain_shift(agc_target));
    if (shift[GAIN_SHIFT_W]) return '0;
    if (shift[GAIN_SHIFT_W-1:STEP_W] != '0) return '1;
    return shift[STEP_W-1:0];
  endfunction

  // Last group of a block in this mode
  function automatic logic [1:0] last_group(input logic [1:0] factor_code);
    case (factor_code)
      2'd1: return 2'd1;
      2'd2: return 2'd3;
      default: return 2'd0;
    endcase
  endfunction

  // Only the low tag bits address the 64 words, the rest are unused on purpose
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [BUF_ADDR_W-1:0] buffer_address(
      input logic [TAG_W-1:0] tag, input logic [1:0] factor_code, input logic [1:0] group);
    case (factor_code)
      2'd1: return {tag[BUF_ADDR_W-2:0], group[0]};
      2'd2: return {tag[BUF_ADDR_W-3:0], group};
      default: return tag[BUF_ADDR_W-1:0];
    endcase
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Start matrices: four rotated regular tetrahedra on the Poincare sphere, X row (xx, Re xy, Im xy)
  // in long units. The list order keeps any four consecutive entries well apart.
  typedef struct packed {
    logic signed [LONG_W-1:0] xx_re;
    logic signed [LONG_W-1:0] xy_re;
    logic signed [LONG_W-1:0] xy_im;
  } scv_pd_seed_t;

  function automatic scv_pd_seed_t seed_row(input logic [SEED_W-1:0] seed);
    case (seed)
      4'd0: seed_row = '{18'sd32768, 18'sd0, 18'sd0};
      4'd1: seed_row = '{18'sd18919, 18'sd26755, 18'sd0};
      4'd2: seed_row = '{18'sd18919, -18'sd13377, 18'sd23171};
      4'd3: seed_row = '{18'sd18919, -18'sd13377, -18'sd23171};
      4'd4: seed_row = '{18'sd29797, -18'sd8649, 18'sd10538};
      4'd5: seed_row = '{18'sd21148, 18'sd23226, 18'sd9330};
      4'd6: seed_row = '{18'sd8680, -18'sd31552, -18'sd1705};
      4'd7: seed_row = '{18'sd27148, 18'sd1487, -18'sd18290};
      4'd8: seed_row = '{18'sd14104, -18'sd3473, -18'sd29373};
      4'd9: seed_row = '{18'sd24300, -18'sd19549, 18'sd10055};
      4'd10: seed_row = '{18'sd18500, 18'sd19424, 18'sd18819};
      4'd11: seed_row = '{18'sd31871, 18'sd5166, -18'sd5592};
      4'd12: seed_row = '{18'sd31050, -18'sd9909, 18'sd3386};
      4'd13: seed_row = '{18'sd13150, -18'sd21750, -18'sd20682};
      4'd14: seed_row = '{18'sd26244, 18'sd16101, -18'sd11215};
      default: seed_row = '{18'sd17938, 18'sd9541, 18'sd25709};
    endcase
  endfunction

  function automatic logic signed [LONG_W-1:0] seed_value(input logic [SEED_W-1:0] seed,
                                                          input int filter, input int part);
    scv_pd_seed_t row;
    row = seed_row(seed);

    // Y row is (-conj(xy), conj(xx)), and xx is real
    case (filter)
      0: return (part == RE) ? row.xx_re : '0;
      1: return (part == RE) ? row.xy_re : row.xy_im;
      2: return (part == RE) ? -row.xy_re : row.xy_im;
      default: return (part == RE) ? row.xx_re : '0;
    endcase
  endfunction

endpackage
