// Flat-port wrapper of the frame unit for the unit testbench
module scv_frame_pilot_tb
  import scv_pkg::*;
#(
    parameter int LANES = 9
) (
    input logic clk,
    input logic rst_n,
    input logic frame_run,
    input logic frame_warm,
    input logic bpsk,
    input logic [3:0] miss_limit,
    input logic diff_decode,
    input logic hold,

    input logic in_valid,
    input logic [TAG_W-1:0] in_tag,
    input logic [POLS-1:0][LANES-1:0][IQ-1:0][SYM_W-1:0] in_data,
    input logic [POLS-1:0][LANES-1:0][PHASE_W-1:0] in_phase,
    input logic [POLS-1:0][LANES-1:0][1:0] in_decision,
    input logic [POLS-1:0][LANES-1:0][FLAGS_W-1:0] in_flags,
    input logic [POLS-1:0][LANES-1:0] in_doubt,
    input logic [POLS-1:0][LANES-1:0] in_excursion,

    output logic out_valid,
    output logic [TAG_W-1:0] out_tag,
    output logic [POLS-1:0][LANES-1:0][IQ-1:0][SYM_W-1:0] out_data,
    output logic [POLS-1:0][LANES-1:0][PHASE_W-1:0] out_phase,
    output logic [POLS-1:0][LANES-1:0][1:0] out_decision,
    output logic [POLS-1:0][LANES-1:0][FLAGS_W-1:0] out_flags,

    output logic frame_locked,
    output logic frame_boundary,
    output logic lock_lost,
    output logic slip_event,
    output logic [POLS-1:0] pilot_event,
    output logic [POLS-1:0] pilot_error,
    output logic [POLS-1:0][1:0] pilot_count,
    output logic [POLS-1:0][1:0] pilot_error_count,
    output logic [1:0] quadrant_x,
    output logic [1:0] quadrant_y,
    output logic pol_swap
);

  scv_sym_if #(
      .LANES(LANES),
      .SPS(1),
      .W(SYM_W)
  ) sym_in ();
  scv_sym_if #(
      .LANES(LANES),
      .SPS(1),
      .W(SYM_W)
  ) sym_out ();
  scv_doubt_if #(
      .LANES(LANES)
  ) doubt ();
  scv_ctrl_if control ();

  always_comb begin
    control.cfg = CFG_DEFAULT;
    control.cfg.modulation = bpsk ? MOD_BPSK : MOD_QPSK;
    control.cfg.frame_miss_limit = miss_limit;
    control.cfg.diff_decode = diff_decode;
    control.ctrl = '0;
    control.ctrl.frame_run = frame_run;
    control.ctrl.frame_warm = frame_warm;
    control.ctrl.hold = hold;
  end

  assign sym_in.valid = in_valid;
  assign sym_in.tag = in_tag;
  assign sym_in.phase = in_phase;
  assign sym_in.decision = in_decision;
  assign doubt.step = in_doubt;
  assign doubt.excursion = in_excursion;

  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      for (int j = 0; j < LANES; j++) begin
        sym_in.data[p][j][0] = in_data[p][j];
        sym_in.flags[p][j] = in_flags[p][j];
        out_data[p][j] = sym_out.data[p][j][0];
        out_flags[p][j] = sym_out.flags[p][j];
      end
    end
  end

  assign out_valid = sym_out.valid;
  assign out_tag = sym_out.tag;
  assign out_phase = sym_out.phase;
  assign out_decision = sym_out.decision;

  scv_frame_pilot #(
      .LANES(LANES)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .in(sym_in.sink),
      .doubt(doubt.sink),
      .out(sym_out.source),
      .control(control.frame_pilot)
  );

  assign frame_locked = control.frame_locked;
  assign frame_boundary = control.frame_boundary;
  assign lock_lost = control.lock_lost;
  assign slip_event = control.slip_event;
  assign pilot_event = control.pilot_event;
  assign pilot_error = control.pilot_error;
  assign pilot_count = control.pilot_count;
  assign pilot_error_count = control.pilot_error_count;
  assign quadrant_x = control.quadrant_x;
  assign quadrant_y = control.quadrant_y;
  assign pol_swap = control.pol_swap;

endmodule
