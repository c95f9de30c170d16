// Link state, loop control and active configuration rules of the supervisor
module scv_supervisor_checker
  import scv_pkg::*;
#(
    parameter int TIMEOUT_SHIFT = 0,
    parameter int MODE_DRAIN = 73
) (
    input logic clk,
    input logic rst_n,
    input scv_link_e state,
    input logic [11+TIMEOUT_SHIFT:0] timer,
    input logic warm,
    input logic saved_valid,
    input scv_ctrl_t ctrl,
    input logic fade,
    input scv_cfg_t active,
    input logic pending,
    input logic apply,
    input logic commit,
    input logic frame_boundary,
    input logic frame_locked,
    input logic eq_false_lock,
    input logic back,
    input logic output_idle
);

  // Armed by the first clock edge in reset, because the history that |=> and $past read is random
  // before it
  /* verilator lint_off PROCASSINIT */
  logic armed = 1'b0;  // testbench code, so it may rely on its initial value
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  localparam int TIMER_W = 12 + TIMEOUT_SHIFT;

  // A warm attempt ends in lock or a cold start within 128 + 384 + 2 x (1,024 + 256 + 128 + 272)
  localparam int WARM_BUDGET = 3872 << TIMEOUT_SHIFT;
  localparam int ATTEMPT_W = 16 + TIMEOUT_SHIFT;

  logic acquiring;
  logic [ATTEMPT_W-1:0] warm_cycles;

  assign acquiring = state inside {LINK_AGC, LINK_TIMING, LINK_CMA, LINK_FFT, LINK_FREQ, LINK_DD,
      LINK_FRAME};

  // Cycles since the last warm start
  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.warm_start) begin
      warm_cycles <= '0;
    end else if (warm_cycles != '1) begin
      warm_cycles <= warm_cycles + 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // Exactly one legal link state
  legal_state :
  assert property (disable iff (!armed || !rst_n) state inside {LINK_RESET, LINK_AGC, LINK_TIMING, LINK_CMA,
      LINK_FFT, LINK_FREQ, LINK_DD, LINK_FRAME, LINK_LOCKED, LINK_FADE, LINK_MODE});

  reset_state_once :
  assert property (disable iff (!armed || !rst_n) state == LINK_RESET |=> state != LINK_RESET);

  // The active configuration moves only on rst_n release or an applied commit
  active_only_at_commit :
  assert property (disable iff (!armed || !rst_n) $past(
      rst_n
  ) && $changed(
      active
  ) |-> $past(
      state == LINK_RESET || apply
  ));

  pending_kept :
  assert property (disable iff (!armed || !rst_n) pending && !apply |=> pending);

  commit_lands :
  assert property (disable iff (!armed || !rst_n) commit |=> pending);

  // In frame lock only a boundary applies a commit, without it only an empty output, and a mode
  // change only at the end of its drain
  apply_at_boundary :
  assert property (disable iff (!armed || !rst_n) apply |-> state == LINK_MODE
      || frame_boundary || (!frame_locked && output_idle));

  apply_in_mode_at_end :
  assert property (disable iff (!armed || !rst_n)
      state == LINK_MODE && apply |-> timer == TIMER_W'(MODE_DRAIN - 1));

  // Rate and modulation change only with a cold start, so no unit sees them mid-frame
  mode_with_cold_start :
  assert property (disable iff (!armed || !rst_n) $past(
      rst_n && state != LINK_RESET
  ) && (active.rate != $past(
      active.rate
  ) || active.modulation != $past(
      active.modulation
  )) |-> ctrl.cold_start);

  mode_entered_at_boundary :
  assert property (disable iff (!armed || !rst_n) state != LINK_MODE ##1 state == LINK_MODE |-> $past(
      frame_boundary
  ));

  mode_ends_cold :
  assert property (disable iff (!armed || !rst_n) state == LINK_MODE ##1 state != LINK_MODE |-> ctrl.cold_start);

  no_mode_from_fade :
  assert property (disable iff (!armed || !rst_n) state == LINK_FADE |=> state != LINK_MODE);

  // Loop control consistent with the state
  hold_in_fade_and_mode :
  assert property (disable iff (!armed || !rst_n) ctrl.hold == (state inside {LINK_FADE, LINK_MODE}));

  frame_kept_in_mode :
  assert property (disable iff (!armed || !rst_n) state == LINK_MODE && $past(
      state == LINK_LOCKED
  ) |-> ctrl.frame_run);

  fade_line :
  assert property (disable iff (!armed || !rst_n) fade == (state == LINK_FADE));

  restart_or_reseed :
  assert property (disable iff (!armed || !rst_n) !(ctrl.cold_start && ctrl.eq_reseed));

  // The flags that made a re-seed are ignored in the cycle of its pulse, so one fault re-seeds once
  reseed_once :
  assert property (disable iff (!armed || !rst_n) ctrl.eq_reseed |=> !ctrl.eq_reseed);

  one_start :
  assert property (disable iff (!armed || !rst_n) !(ctrl.warm_start && ctrl.cold_start));

  // A warm start re-seeds only when a false lock ends the lock
  warm_reseed_after_lock :
  assert property (disable iff (!armed || !rst_n) ctrl.warm_start && ctrl.eq_reseed |-> $past(
      state == LINK_LOCKED
  ));

  false_lock_ends_lock :
  assert property (disable iff (!armed || !rst_n) state == LINK_LOCKED && eq_false_lock |=>
      ctrl.cold_start || (ctrl.warm_start && ctrl.eq_reseed) || state inside {LINK_FADE, LINK_MODE});

  warm_start_enters_agc :
  assert property (disable iff (!armed || !rst_n) ctrl.warm_start |-> state == LINK_AGC && warm);

  warm_needs_copy :
  assert property (disable iff (!armed || !rst_n) ctrl.warm_start |-> saved_valid);

  // Saved state only in lock, never beside a start
  saved_state_in_lock :
  assert property (disable iff (!armed || !rst_n) ctrl.snapshot || ctrl.promote |-> state == LINK_LOCKED);

  frame_warm_in_warm_search :
  assert property (disable iff (!armed || !rst_n) ctrl.frame_warm |-> state == LINK_FRAME && warm);

  no_fft_in_warm :
  assert property (disable iff (!armed || !rst_n) state == LINK_FFT |-> !warm);

  age_steady_in_warm :
  assert property (disable iff (!armed || !rst_n) warm && acquiring && !ctrl.warm_start |=>
      !(warm && acquiring && !ctrl.warm_start) || $stable(
      ctrl.saved_age
  ));

  warm_in_budget :
  assert property (disable iff (!armed || !rst_n)
      warm && acquiring && !ctrl.warm_start |-> warm_cycles < ATTEMPT_W'(WARM_BUDGET - 1));

  dd_needs_equalizer :
  assert property (disable iff (!armed || !rst_n) ctrl.eq_dd |-> ctrl.eq_run);

  frame_needs_dd :
  assert property (disable iff (!armed || !rst_n) ctrl.frame_run |-> ctrl.eq_dd);

  cold_start_enters_agc :
  assert property (disable iff (!armed || !rst_n) ctrl.cold_start |-> state == LINK_AGC);

  // Progress: no acquisition state outlives its timeout
  agc_bounded :
  assert property (disable iff (!armed || !rst_n) state == LINK_AGC |-> timer < TIMER_W'(192 << TIMEOUT_SHIFT));

  timing_bounded :
  assert property (disable iff (!armed || !rst_n)
      state == LINK_TIMING |-> timer < TIMER_W'(2048 << TIMEOUT_SHIFT));

  cma_bounded :
  assert property (disable iff (!armed || !rst_n) state == LINK_CMA |-> timer < TIMER_W'(1024 << TIMEOUT_SHIFT));

  frame_bounded :
  assert property (disable iff (!armed || !rst_n) state == LINK_FRAME |-> timer < TIMER_W'(544 << TIMEOUT_SHIFT));

  warm_agc_bounded :
  assert property (disable iff (!armed || !rst_n)
      warm && state == LINK_AGC |-> timer < TIMER_W'(128 << TIMEOUT_SHIFT));

  warm_timing_bounded :
  assert property (disable iff (!armed || !rst_n)
      warm && state == LINK_TIMING |-> timer < TIMER_W'(384 << TIMEOUT_SHIFT));

  warm_freq_bounded :
  assert property (disable iff (!armed || !rst_n)
      warm && state == LINK_FREQ |-> timer < TIMER_W'(256 << TIMEOUT_SHIFT));

  warm_frame_bounded :
  assert property (disable iff (!armed || !rst_n)
      warm && state == LINK_FRAME |-> timer < TIMER_W'(272 << TIMEOUT_SHIFT));

  mode_bounded :
  assert property (disable iff (!armed || !rst_n) state == LINK_MODE |-> timer < TIMER_W'(MODE_DRAIN));

  fade_bounded :
  assert property (disable iff (!armed || !rst_n)
      state == LINK_FADE |-> timer < TIMER_W'(4000 << TIMEOUT_SHIFT));

  // A fade ends only with a start, and its last cycle starts cold unless the signal is back
  fade_ends_with_start :
  assert property (disable iff (!armed || !rst_n) state == LINK_FADE ##1 state != LINK_FADE |->
      ctrl.cold_start || ctrl.warm_start);

  fade_expires_cold :
  assert property (disable iff (!armed || !rst_n) state == LINK_FADE
      && timer == TIMER_W'((4000 << TIMEOUT_SHIFT) - 1) && !back |=> ctrl.cold_start);

endmodule
