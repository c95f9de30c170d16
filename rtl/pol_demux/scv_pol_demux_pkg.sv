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

  // Start matrices: a regular tetrahedron on the Poincare sphere, X row in long units
  function automatic logic signed [LONG_W-1:0] seed_value(input logic [1:0] seed, input int filter,
                                                          input int part);
    logic signed [LONG_W-1:0] xx_re;
    logic signed [LONG_W-1:0] xy_re;
    logic signed [LONG_W-1:0] xy_im;
    case (seed)
      2'd0: begin
        xx_re = 18'sd32768;
        xy_re = 18'sd0;
        xy_im = 18'sd0;
      end
      2'd1: begin
        xx_re = 18'sd18919;
        xy_re = 18'sd26755;
        xy_im = 18'sd0;
      end
      2'd2: begin
        xx_re = 18'sd18919;
        xy_re = -18'sd13377;
        xy_im = 18'sd23171;
      end
      default: begin
        xx_re = 18'sd18919;
        xy_re = -18'sd13377;
        xy_im = -18'sd23171;
      end
    endcase

    // Y row is (-conj(xy), conj(xx)), and xx is real
    case (filter)
      0: return (part == RE) ? xx_re : '0;
      1: return (part == RE) ? xy_re : xy_im;
      2: return (part == RE) ? -xy_re : xy_im;
      default: return (part == RE) ? xx_re : '0;
    endcase
  endfunction

endpackage
