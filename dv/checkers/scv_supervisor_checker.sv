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
    input scv_ctrl_t ctrl,
    input logic fade,
    input scv_cfg_t active,
    input logic pending,
    input logic apply,
    input logic commit,
    input logic frame_boundary,
    input logic frame_locked,
    input logic output_idle
);

  localparam int TIMER_W = 12 + TIMEOUT_SHIFT;

  default clocking cb @(posedge clk);
  endclocking

  // Exactly one legal link state
  legal_state :
  assert property (disable iff (!rst_n) state inside {LINK_RESET, LINK_AGC, LINK_TIMING, LINK_CMA,
      LINK_FFT, LINK_FREQ, LINK_DD, LINK_FRAME, LINK_LOCKED, LINK_FADE, LINK_MODE});

  reset_state_once :
  assert property (disable iff (!rst_n) state == LINK_RESET |=> state != LINK_RESET);

  // The active configuration moves only on rst_n release or an applied commit
  active_only_at_commit :
  assert property (disable iff (!rst_n) $past(
      rst_n
  ) && $changed(
      active
  ) |-> $past(
      state == LINK_RESET || apply
  ));

  pending_kept :
  assert property (disable iff (!rst_n) pending && !apply |=> pending);

  commit_lands :
  assert property (disable iff (!rst_n) commit |=> pending);

  // In frame lock only a boundary applies a commit, without it only an empty output
  apply_at_boundary :
  assert property (disable iff (!rst_n) apply |-> frame_boundary || (!frame_locked && output_idle));

  // Loop control consistent with the state
  hold_in_fade_and_mode :
  assert property (disable iff (!rst_n) ctrl.hold == (state inside {LINK_FADE, LINK_MODE}));

  frame_kept_in_mode :
  assert property (disable iff (!rst_n) state == LINK_MODE && $past(
      state == LINK_LOCKED
  ) |-> ctrl.frame_run);

  fade_line :
  assert property (disable iff (!rst_n) fade == (state == LINK_FADE));

  restart_or_reseed :
  assert property (disable iff (!rst_n) !(ctrl.cold_start && ctrl.eq_reseed));

  dd_needs_equalizer :
  assert property (disable iff (!rst_n) ctrl.eq_dd |-> ctrl.eq_run);

  frame_needs_dd :
  assert property (disable iff (!rst_n) ctrl.frame_run |-> ctrl.eq_dd);

  cold_start_enters_agc :
  assert property (disable iff (!rst_n) ctrl.cold_start |-> state == LINK_AGC);

  // Progress: no acquisition state outlives its timeout
  agc_bounded :
  assert property (disable iff (!rst_n) state == LINK_AGC |-> timer < TIMER_W'(192 << TIMEOUT_SHIFT));

  timing_bounded :
  assert property (disable iff (!rst_n)
      state == LINK_TIMING |-> timer < TIMER_W'(2048 << TIMEOUT_SHIFT));

  cma_bounded :
  assert property (disable iff (!rst_n) state == LINK_CMA |-> timer < TIMER_W'(1024 << TIMEOUT_SHIFT));

  frame_bounded :
  assert property (disable iff (!rst_n) state == LINK_FRAME |-> timer < TIMER_W'(544 << TIMEOUT_SHIFT));

  mode_bounded :
  assert property (disable iff (!rst_n) state == LINK_MODE |-> timer < TIMER_W'(MODE_DRAIN));

endmodule
