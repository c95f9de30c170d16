// Dwell limits of the link states and the return to lock within the cold budget
`include "scv_formal_assert.svh"

module scv_supervisor_lock_checker
  import scv_pkg::*;
#(
    parameter bit FAIR          = 1'b1,
    parameter int TIMEOUT_SHIFT = 0,
    parameter int MODE_LIMIT    = TIMEOUT_SHIFT == 0 ? 73 : 145
) (
    input logic clk,
    input logic rst_n,
    input scv_link_e state,
    input logic [11+TIMEOUT_SHIFT:0] timer,
    input logic [1:0] seed,
    input scv_ctrl_t ctrl,
    input logic [POWER_W-1:0] threshold,
    input logic power_valid,
    input logic [POWER_W-1:0] power,
    input logic agc_settled,
    input logic timing_locked,
    input logic cma_converged,
    input logic eq_singular,
    input logic eq_false_lock,
    input logic freq_locked,
    input logic frame_locked,
    input logic commit,
    input scv_cfg_t shadow,
    input scv_cfg_t committed,
    input scv_cfg_t active,
    input logic pending,
    input scv_cfg_t pending_cfg,
    input logic mode_change
);

  // Timeouts of the full build, scaled by 2^TIMEOUT_SHIFT, and the drain of a mode change
  localparam int AGC_LIMIT = 192 << TIMEOUT_SHIFT;
  localparam int TIMING_LIMIT = 2048 << TIMEOUT_SHIFT;
  localparam int CMA_LIMIT = 1024 << TIMEOUT_SHIFT;
  localparam int FFT_LIMIT = 2048 << TIMEOUT_SHIFT;
  localparam int FREQ_LIMIT = 896 << TIMEOUT_SHIFT;
  localparam int DD_LIMIT = 128 << TIMEOUT_SHIFT;
  localparam int FRAME_LIMIT = 544 << TIMEOUT_SHIFT;
  localparam int SEEDS = 4;
  localparam int MATRIX_BUDGET = CMA_LIMIT + FREQ_LIMIT + DD_LIMIT + FRAME_LIMIT;
  localparam int COLD_BUDGET = AGC_LIMIT + TIMING_LIMIT + SEEDS * MATRIX_BUDGET;
  localparam int DWELL_W = 12 + TIMEOUT_SHIFT;
  localparam int ATTEMPT_W = 15 + TIMEOUT_SHIFT;
  localparam logic [1:0] LAST_SEED = 2'(SEEDS - 1);

  // Cycles spent in the state since it was entered, and since reset or the last loss of lock
  logic after_reset;
  scv_link_e last_state;
  logic [DWELL_W-1:0] last_dwell;
  logic [ATTEMPT_W-1:0] last_attempt;
  logic entered;
  logic last_mode_change;
  logic [DWELL_W-1:0] dwell;
  logic [ATTEMPT_W-1:0] attempt;

  // A mode change inside LINK_MODE starts the drain again
  assign entered = after_reset || state != last_state || ctrl.cold_start || ctrl.eq_reseed
      || last_mode_change;
  assign dwell = entered ? '0 : last_dwell + DWELL_W'(last_dwell != '1);
  assign attempt = after_reset ? '0
      : (last_state == LINK_LOCKED && state != LINK_LOCKED) ? ATTEMPT_W'(1)
      : last_attempt + ATTEMPT_W'(last_attempt != '1);

  always_ff @(posedge clk) begin
    after_reset <= !rst_n;
    last_state <= state;
    last_mode_change <= mode_change;
    last_dwell <= dwell;
    last_attempt <= attempt;
  end

  // Timeout of each state, and the worst-case cycles of an attempt spent before entering it
  logic [DWELL_W:0] limit;
  logic [ATTEMPT_W-1:0] matrix_start;
  logic [ATTEMPT_W-1:0] spent;

  always_comb begin
    case (state)
      LINK_RESET: limit = 1;
      LINK_AGC: limit = AGC_LIMIT;
      LINK_TIMING: limit = TIMING_LIMIT;
      LINK_CMA: limit = CMA_LIMIT;
      LINK_FFT: limit = FFT_LIMIT;
      LINK_FREQ: limit = FREQ_LIMIT;
      LINK_DD: limit = DD_LIMIT;
      LINK_FRAME: limit = FRAME_LIMIT;
      LINK_MODE: limit = MODE_LIMIT;
      default: limit = '0;
    endcase
  end

  // The FFT state is left out, as in the release build
  assign matrix_start = ATTEMPT_W'(AGC_LIMIT + TIMING_LIMIT)
      + ATTEMPT_W'(ctrl.eq_seed) * ATTEMPT_W'(MATRIX_BUDGET);

  always_comb begin
    case (state)
      LINK_AGC: spent = '0;
      LINK_TIMING: spent = ATTEMPT_W'(AGC_LIMIT);
      LINK_CMA: spent = matrix_start;
      LINK_FREQ: spent = matrix_start + ATTEMPT_W'(CMA_LIMIT);
      LINK_DD: spent = matrix_start + ATTEMPT_W'(CMA_LIMIT + FREQ_LIMIT);
      LINK_FRAME: spent = matrix_start + ATTEMPT_W'(CMA_LIMIT + FREQ_LIMIT + DD_LIMIT);
      default: spent = ATTEMPT_W'(COLD_BUDGET);
    endcase
  end

  // Dwell in each state, where fade and lock have no limit
  `SCV_ASSERT(dwell_bound, state inside {LINK_LOCKED, LINK_FADE, LINK_MODE}
      || {1'b0, dwell} < limit)

  `SCV_ASSERT(mode_dwell_bound, state != LINK_MODE || {1'b0, dwell} < limit)

  // The state timer and the seed are the ones seen outside
  `SCV_ASSERT(timer_tracks_dwell, timer == dwell)

  `SCV_ASSERT(seed_shown, ctrl.eq_seed == seed)

  if (FAIR) begin : g_fair
    logic last_matrix;
    logic polarization_failure;

    assign last_matrix = ctrl.eq_seed == LAST_SEED;
    assign polarization_failure = eq_singular || eq_false_lock;

    // Signal present and no change of rate or modulation
    `SCV_ASSUME(signal_present, !power_valid || power >= threshold)

    `SCV_ASSUME(same_mode, !commit
        || (shadow.rate == committed.rate && shadow.modulation == committed.modulation))

    `SCV_ASSUME(committed_mode_kept, state == LINK_RESET
        || (committed.rate == active.rate && committed.modulation == active.modulation))

    // Steps that end in a cold start on timeout finish in time on every start matrix
    `SCV_ASSUME(agc_in_time, !(state == LINK_AGC && dwell == DWELL_W'(AGC_LIMIT - 1))
        || agc_settled)

    `SCV_ASSUME(timing_in_time, !(state == LINK_TIMING && dwell == DWELL_W'(TIMING_LIMIT - 1))
        || timing_locked)

    `SCV_ASSUME(freq_in_time, !(state == LINK_FREQ && dwell == DWELL_W'(FREQ_LIMIT - 1))
        || freq_locked || (polarization_failure && !last_matrix))

    // The last start matrix converges and frames in time, with no polarization failure
    `SCV_ASSUME(last_matrix_clean,
        !(last_matrix && state inside {LINK_CMA, LINK_FREQ, LINK_DD, LINK_FRAME})
        || !polarization_failure)

    `SCV_ASSUME(cma_in_time,
        !(last_matrix && state == LINK_CMA && dwell == DWELL_W'(CMA_LIMIT - 1)) || cma_converged)

    `SCV_ASSUME(frame_in_time,
        !(last_matrix && state == LINK_FRAME && dwell == DWELL_W'(FRAME_LIMIT - 1))
        || frame_locked)

    // We count an attempt from reset or from the loss of lock, not from the cold start pulse, so
    // that a cold start in the middle of an attempt cannot hide a missed budget.
    `SCV_ASSERT(lock_in_budget, state == LINK_LOCKED || attempt <= ATTEMPT_W'(COLD_BUDGET))

    `SCV_ASSERT(attempt_on_schedule,
        !(state inside {LINK_AGC, LINK_TIMING, LINK_CMA, LINK_FREQ, LINK_DD, LINK_FRAME})
        || attempt <= spent + ATTEMPT_W'(dwell) + 1'b1)

    `SCV_ASSERT(cold_start_only_from_lock, !ctrl.cold_start || after_reset
        || last_state == LINK_RESET || last_state == LINK_LOCKED)

    `SCV_ASSERT(pending_same_mode, !pending
        || (pending_cfg.rate == active.rate && pending_cfg.modulation == active.modulation))

    // The assumptions still let the link lock
    `SCV_COVER(lock_reached, state == LINK_LOCKED)

    `SCV_ASSERT(no_fade_or_mode, !(state inside {LINK_FADE, LINK_MODE, LINK_FFT}))
  end

endmodule
