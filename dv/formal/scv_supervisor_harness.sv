// Supervisor with every status input and the register side left to the stimulus
`include "scv_formal_assert.svh"

module scv_supervisor_harness
  import scv_pkg::*;
#(
    parameter int TIMEOUT_SHIFT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic power_valid,
    input logic [POWER_W-1:0] power,
    input logic power_sat,
    input logic agc_settled,
    input logic timing_locked,
    input logic cma_converged,
    input logic eq_singular,
    input logic eq_false_lock,
    input logic freq_locked,
    input logic fft_done,
    input logic frame_locked,
    input logic frame_boundary,
    input logic lock_lost,
    input logic slip_event,
    input logic [POLS-1:0] pilot_event,
    input logic [POLS-1:0] pilot_error,
    input logic commit,
    input scv_cfg_t shadow,
    input scv_cfg_t committed,
    output scv_link_e link_state,
    output scv_ctrl_t ctrl,
    output scv_cfg_t active,
    output logic fade_detect
);

  scv_ctrl_if control ();
  scv_reg_if registers ();
  logic started = 1'b0;

  // Every run starts in reset
  always_ff @(posedge clk) started <= 1'b1;

  reset_first :
  assume property (@(posedge clk) started || !rst_n);

  assign control.power_valid = power_valid;
  assign control.power = power;
  assign control.power_sat = power_sat;
  assign control.agc_settled = agc_settled;
  assign control.timing_locked = timing_locked;
  assign control.cma_converged = cma_converged;
  assign control.eq_singular = eq_singular;
  assign control.eq_false_lock = eq_false_lock;
  assign control.freq_locked = freq_locked;
  assign control.fft_done = fft_done;
  assign control.frame_locked = frame_locked;
  assign control.frame_boundary = frame_boundary;
  assign control.lock_lost = lock_lost;
  assign control.slip_event = slip_event;
  assign control.pilot_event = pilot_event;
  assign control.pilot_error = pilot_error;
  assign registers.commit = commit;
  assign registers.shadow = shadow;
  assign registers.committed = committed;
  assign link_state = control.link_state;
  assign ctrl = control.ctrl;
  assign active = registers.active;

`ifdef SCV_QUIET_COVER
  // The cover run holds the inputs that play no part in reaching lock, which shortens its search.
  `SCV_ASSUME(quiet_pilots, pilot_event == '0 && pilot_error == '0 && !slip_event && !lock_lost)

  `SCV_ASSUME(quiet_registers, !commit && shadow == CFG_DEFAULT && committed == CFG_DEFAULT)

  `SCV_ASSUME(quiet_power, !power_sat)
`endif

  scv_supervisor #(
      .TIMEOUT_SHIFT(TIMEOUT_SHIFT)
  ) u_supervisor (
      .clk(clk),
      .rst_n(rst_n),
      .control(control.supervisor),
      .registers(registers.supervisor),
      .fade_detect(fade_detect)
  );

endmodule
