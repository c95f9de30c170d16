// Dwell limits of the link states, the attempt budgets and the return to lock
`include "scv_formal_assert.svh"

module scv_supervisor_lock_checker
  import scv_pkg::*;
#(
    parameter bit FAIR          = 1'b1,
    parameter int TIMEOUT_SHIFT = 0,
    parameter int MODE_LIMIT    = TIMEOUT_SHIFT == 0 ? 77 : 177
) (
    input logic clk,
    input logic rst_n,
    input scv_link_e state,
    input logic [11+TIMEOUT_SHIFT:0] timer,
    input logic [SEED_W-1:0] seed,
    input logic [1:0] tries,
    input logic warm,
    input scv_ctrl_t ctrl,
    input logic [POWER_W-1:0] threshold,
    input logic power_valid,
    input logic [POWER_W-1:0] power,
    input logic agc_settled,
    input logic timing_locked,
    input logic cma_converged,
    input logic eq_singular,
    input logic eq_false_lock,
    input logic fft_done,
    input logic freq_locked,
    input logic frame_locked,
    input logic frame_boundary,
    input logic commit,
    input scv_cfg_t shadow,
    input scv_cfg_t committed,
    input scv_cfg_t active,
    input logic pending,
    input scv_cfg_t pending_cfg
);

  // Timeouts of the full build, scaled by 2^TIMEOUT_SHIFT, and the drain of a mode change
  localparam int AGC_LIMIT = 192 << TIMEOUT_SHIFT;
  localparam int TIMING_LIMIT = 2048 << TIMEOUT_SHIFT;
  localparam int CMA_LIMIT = 1024 << TIMEOUT_SHIFT;
  localparam int FFT_LIMIT = 2048 << TIMEOUT_SHIFT;
  localparam int FREQ_LIMIT = 896 << TIMEOUT_SHIFT;
  localparam int DD_LIMIT = 128 << TIMEOUT_SHIFT;
  localparam int FRAME_LIMIT = 544 << TIMEOUT_SHIFT;
  localparam int WARM_AGC_LIMIT = 128 << TIMEOUT_SHIFT;
  localparam int WARM_TIMING_LIMIT = 384 << TIMEOUT_SHIFT;
  localparam int WARM_FREQ_LIMIT = 256 << TIMEOUT_SHIFT;
  localparam int WARM_FRAME_LIMIT = 272 << TIMEOUT_SHIFT;
  localparam int FADE_LIMIT = 4000 << TIMEOUT_SHIFT;

  // Budgets: four cold matrices, the held taps and one re-seed in a warm attempt
  localparam int COLD_MATRIX = CMA_LIMIT + FFT_LIMIT + FREQ_LIMIT + DD_LIMIT + FRAME_LIMIT;
  localparam int COLD_BUDGET = AGC_LIMIT + TIMING_LIMIT + 4 * COLD_MATRIX;
  localparam int WARM_MATRIX = CMA_LIMIT + WARM_FREQ_LIMIT + DD_LIMIT + WARM_FRAME_LIMIT;
  localparam int WARM_BUDGET = WARM_AGC_LIMIT + WARM_TIMING_LIMIT + 2 * WARM_MATRIX;
  localparam int DWELL_W = 12 + TIMEOUT_SHIFT;
  localparam int ATTEMPT_W = 15 + TIMEOUT_SHIFT;

  // Cycles in the state, since the start of the attempt, and since reset or the loss of lock
  logic after_reset;
  scv_link_e last_state;
  logic last_warm;
  logic last_boundary;
  scv_cfg_t last_active;
  logic [DWELL_W-1:0] last_dwell;
  logic [ATTEMPT_W-1:0] last_attempt;
  logic [ATTEMPT_W-1:0] last_episode;
  logic entered;
  logic started;
  logic acquiring;
  logic [DWELL_W-1:0] dwell;
  logic [ATTEMPT_W-1:0] attempt;
  logic [ATTEMPT_W-1:0] episode;

  assign started = ctrl.cold_start || ctrl.warm_start;
  assign acquiring = state inside {LINK_AGC, LINK_TIMING, LINK_CMA, LINK_FFT, LINK_FREQ, LINK_DD,
      LINK_FRAME};

  assign entered = after_reset || state != last_state || started || ctrl.eq_reseed;
  assign dwell = entered ? '0 : last_dwell + DWELL_W'(last_dwell != '1);
  assign attempt = after_reset || started ? '0 : last_attempt + ATTEMPT_W'(last_attempt != '1);
  assign episode = after_reset || (last_state == LINK_LOCKED && state != LINK_LOCKED) ? '0
      : last_episode + ATTEMPT_W'(last_episode != '1);

  always_ff @(posedge clk) begin
    after_reset <= !rst_n;
    last_state <= state;
    last_warm <= warm;
    last_boundary <= frame_boundary;
    last_active <= active;
    last_dwell <= dwell;
    last_attempt <= attempt;
    last_episode <= episode;
  end

  // Timeout of each state
  logic [DWELL_W:0] limit;

  always_comb begin
    case (state)
      LINK_RESET: limit = 1;
      LINK_AGC: limit = warm ? WARM_AGC_LIMIT : AGC_LIMIT;
      LINK_TIMING: limit = warm ? WARM_TIMING_LIMIT : TIMING_LIMIT;
      LINK_CMA: limit = CMA_LIMIT;
      LINK_FFT: limit = FFT_LIMIT;
      LINK_FREQ: limit = warm ? WARM_FREQ_LIMIT : FREQ_LIMIT;
      LINK_DD: limit = DD_LIMIT;
      LINK_FRAME: limit = warm ? WARM_FRAME_LIMIT : FRAME_LIMIT;
      LINK_MODE: limit = MODE_LIMIT;
      LINK_FADE: limit = FADE_LIMIT;
      default: limit = '0;
    endcase
  end

  // Worst-case cycles of an attempt spent before entering the state on this start matrix
  logic [ATTEMPT_W-1:0] matrix_start;
  logic [ATTEMPT_W-1:0] spent;

  always_comb begin
    if (warm) begin
      matrix_start = ATTEMPT_W'(WARM_AGC_LIMIT + WARM_TIMING_LIMIT)
          + ATTEMPT_W'(tries) * ATTEMPT_W'(WARM_MATRIX);
      case (state)
        LINK_AGC: spent = '0;
        LINK_TIMING: spent = ATTEMPT_W'(WARM_AGC_LIMIT);
        LINK_CMA: spent = matrix_start;
        LINK_FREQ: spent = matrix_start + ATTEMPT_W'(CMA_LIMIT);
        LINK_DD: spent = matrix_start + ATTEMPT_W'(CMA_LIMIT + WARM_FREQ_LIMIT);
        LINK_FRAME: spent = matrix_start + ATTEMPT_W'(CMA_LIMIT + WARM_FREQ_LIMIT + DD_LIMIT);
        default: spent = ATTEMPT_W'(WARM_BUDGET);
      endcase
    end else begin
      matrix_start = ATTEMPT_W'(AGC_LIMIT + TIMING_LIMIT)
          + ATTEMPT_W'(tries) * ATTEMPT_W'(COLD_MATRIX);
      case (state)
        LINK_AGC: spent = '0;
        LINK_TIMING: spent = ATTEMPT_W'(AGC_LIMIT);
        LINK_CMA: spent = matrix_start;
        LINK_FFT: spent = matrix_start + ATTEMPT_W'(CMA_LIMIT);
        LINK_FREQ: spent = matrix_start + ATTEMPT_W'(CMA_LIMIT + FFT_LIMIT);
        LINK_DD: spent = matrix_start + ATTEMPT_W'(CMA_LIMIT + FFT_LIMIT + FREQ_LIMIT);
        LINK_FRAME:
        spent = matrix_start + ATTEMPT_W'(CMA_LIMIT + FFT_LIMIT + FREQ_LIMIT + DD_LIMIT);
        default: spent = ATTEMPT_W'(COLD_BUDGET);
      endcase
    end
  end

  // Dwell in each state, where only lock has no limit
  `SCV_ASSERT(dwell_bound, state inside {LINK_LOCKED, LINK_MODE} || {1'b0, dwell} < limit)

  // The drain of a mode change runs from the boundary to its end whatever commits come, keeps the
  // old mode throughout, and applies the new one only with the cold start that ends it
  `SCV_ASSERT(mode_dwell_bound, state != LINK_MODE || {1'b0, dwell} < limit)

  `SCV_ASSERT(mode_dwell_entry, state != LINK_MODE || last_state == LINK_MODE || last_boundary)

  `SCV_ASSERT(mode_dwell_steady, state != LINK_MODE || after_reset || active == last_active)

  `SCV_ASSERT(mode_dwell_exit, after_reset || last_state != LINK_MODE || state == LINK_MODE
      || ctrl.cold_start)

  `SCV_ASSERT(mode_dwell_with_start, after_reset || last_state == LINK_RESET
      || (active.rate == last_active.rate && active.modulation == last_active.modulation)
      || ctrl.cold_start)

  `SCV_ASSERT(mode_dwell_not_in_fade, !(state == LINK_MODE && last_state == LINK_FADE))

  // The state timer and the start-matrix entry are the ones seen outside
  `SCV_ASSERT(timer_tracks_dwell, timer == dwell)

  `SCV_ASSERT(seed_shown, state == LINK_RESET || ctrl.eq_seed == seed)

  // Start, re-seed and search pulses show in the first cycle of their state only, which is where the
  // supervisor ignores the status flags that the units have not yet cleared
  `SCV_ASSERT(start_at_entry, !started || (state == LINK_AGC && dwell == '0))

  // A false lock in lock re-seeds with the warm start that leaves it
  `SCV_ASSERT(reseed_at_entry, !ctrl.eq_reseed || ((state == LINK_CMA || ctrl.warm_start)
      && dwell == '0))

  `SCV_ASSERT(fft_start_at_entry, !ctrl.fft_start || (state == LINK_FFT && dwell == '0))

  // Every attempt keeps to its schedule, so it locks or starts again within its budget
  `SCV_ASSERT(warm_tries, !warm || tries <= 2'd1)

  `SCV_ASSERT(no_fft_in_warm, !(warm && state == LINK_FFT))

  `SCV_ASSERT(attempt_on_schedule, !acquiring || attempt <= spent + ATTEMPT_W'(dwell))

  `SCV_ASSERT(warm_in_budget, !(warm && acquiring) || attempt < ATTEMPT_W'(WARM_BUDGET))

  `SCV_ASSERT(cold_in_budget, !(!warm && acquiring) || attempt < ATTEMPT_W'(COLD_BUDGET))

  if (FAIR) begin : g_fair
    logic last_matrix;
    logic polarization_failure;

    assign last_matrix = tries == 2'd3;
    assign polarization_failure = eq_singular || eq_false_lock;

    // Signal present and no change of rate or modulation
    `SCV_ASSUME(signal_present, !power_valid || power >= threshold)

    `SCV_ASSUME(same_mode, !commit
        || (shadow.rate == committed.rate && shadow.modulation == committed.modulation))

    `SCV_ASSUME(committed_mode_kept, state == LINK_RESET
        || (committed.rate == active.rate && committed.modulation == active.modulation))

    // Cold steps that end in a cold start on timeout finish in time on every start matrix. A warm
    // attempt gets no such help, so it may fail anywhere.
    `SCV_ASSUME(agc_in_time, !(!warm && state == LINK_AGC && dwell == DWELL_W'(AGC_LIMIT - 1))
        || agc_settled)

    `SCV_ASSUME(timing_in_time,
        !(!warm && state == LINK_TIMING && dwell == DWELL_W'(TIMING_LIMIT - 1)) || timing_locked)

    `SCV_ASSUME(fft_in_time, !(!warm && state == LINK_FFT && dwell == DWELL_W'(FFT_LIMIT - 1))
        || fft_done || (polarization_failure && !last_matrix))

    `SCV_ASSUME(freq_in_time, !(!warm && state == LINK_FREQ && dwell == DWELL_W'(FREQ_LIMIT - 1))
        || freq_locked || (polarization_failure && !last_matrix))

    // The last cold start matrix converges and frames in time, with no polarization failure
    `SCV_ASSUME(last_matrix_clean, !(!warm && last_matrix && state inside {LINK_CMA, LINK_FFT,
        LINK_FREQ, LINK_DD, LINK_FRAME}) || !polarization_failure)

    `SCV_ASSUME(cma_in_time, !(!warm && last_matrix && state == LINK_CMA
        && dwell == DWELL_W'(CMA_LIMIT - 1)) || cma_converged)

    `SCV_ASSUME(frame_in_time, !(!warm && last_matrix && state == LINK_FRAME
        && dwell == DWELL_W'(FRAME_LIMIT - 1)) || frame_locked)

    // A warm attempt starts only at the loss of lock, and a cold one only after reset, at the loss
    // of lock or when a warm attempt fails. We count the episode from reset or the loss of lock,
    // so a cold start in the middle of a cold attempt cannot hide a missed budget.
    `SCV_ASSERT(warm_start_from_lock, !ctrl.warm_start || (!after_reset
        && last_state == LINK_LOCKED))

    `SCV_ASSERT(cold_start_on_schedule, !ctrl.cold_start || after_reset
        || last_state inside {LINK_RESET, LINK_LOCKED} || last_warm)

    `SCV_ASSERT(episode_tracks_attempt, !acquiring || (warm ? episode == attempt
        : episode <= attempt + ATTEMPT_W'(WARM_BUDGET)))

    `SCV_ASSERT(lock_in_budget, state == LINK_LOCKED || state == LINK_RESET
        || episode <= ATTEMPT_W'(WARM_BUDGET + COLD_BUDGET))

    `SCV_ASSERT(pending_same_mode, !pending
        || (pending_cfg.rate == active.rate && pending_cfg.modulation == active.modulation))

    `SCV_ASSERT(no_fade_or_mode, !(state inside {LINK_FADE, LINK_MODE}))

    // The assumptions still let the link lock
    `SCV_COVER(lock_reached, state == LINK_LOCKED)
  end

endmodule
