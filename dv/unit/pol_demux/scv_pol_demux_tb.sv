// Flat-port wrapper of scv_pol_demux for the unit testbench
module scv_pol_demux_tb
  import scv_pkg::*;
  import scv_pol_demux_pkg::*;
#(
    parameter int LANES = 9
) (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input logic [TAG_W-1:0] in_tag,
    input logic [POLS*LANES*2*IQ*SAMPLE_W-1:0] in_data,
    input logic [POLS*LANES-1:0] in_sat,
    input logic [POLS*LANES-1:0] in_low_power,

    input logic dd_valid,
    input logic [TAG_W-1:0] dd_tag,
    input logic [POLS*LANES*IQ*ERR_W-1:0] dd_err_data,
    input logic [POLS*LANES-1:0] dd_err_valid,

    input logic [1:0] rate,
    input logic [3:0] cma_step,
    input logic [3:0] dd_step,
    input logic [7:0] agc_target,
    input logic modulation,
    input logic [7:0] bpsk_gate,
    input logic hold,
    input logic cold_start,
    input logic eq_run,
    input logic eq_dd,
    input logic eq_reseed,
    input logic [SEED_W-1:0] eq_seed,
    input logic warm_start,
    input logic snapshot,
    input logic promote,
    input logic frame_locked,
    input logic [POLS-1:0] pilot_event,
    input logic [POLS-1:0] pilot_error,

    output logic out_valid,
    output logic [TAG_W-1:0] out_tag,
    output logic [POLS*LANES*IQ*SYM_W-1:0] out_data,
    output logic [POLS*LANES*FLAGS_W-1:0] out_flags,
    output logic cma_converged,
    output logic eq_singular,
    output logic eq_false_lock,
    output logic tap_update,
    output logic [3:0] update_shift,
    output logic [FILTERS*TAPS*IQ*LONG_W-1:0] long_taps,
    output logic [POLS*POLS*IQ*JONES_W-1:0] center_tap
);

  scv_sym_if #(
      .LANES(LANES),
      .SPS(2),
      .W(SAMPLE_W)
  ) in_if ();
  scv_sym_if #(
      .LANES(LANES),
      .SPS(1),
      .W(SYM_W)
  ) out_if ();
  scv_dd_err_if #(
      .LANES(LANES),
      .W(ERR_W)
  ) dd_if ();
  scv_ctrl_if control ();

  assign in_if.valid = in_valid;
  assign in_if.tag = in_tag;
  assign in_if.data = in_data;
  assign in_if.phase = '0;
  assign in_if.decision = '0;
  for (genvar p = 0; p < POLS; p++) begin : g_pol
    for (genvar j = 0; j < LANES; j++) begin : g_lane
      always_comb begin
        in_if.flags[p][j] = '0;
        in_if.flags[p][j].sat = in_sat[p*LANES+j];
        in_if.flags[p][j].low_power = in_low_power[p*LANES+j];
      end
    end
  end

  assign dd_if.valid = dd_valid;
  assign dd_if.tag = dd_tag;
  assign dd_if.err = dd_err_data;
  assign dd_if.err_valid = dd_err_valid;

  always_comb begin
    control.cfg = CFG_DEFAULT;
    control.cfg.rate = scv_rate_e'(rate);
    control.cfg.cma_step = cma_step;
    control.cfg.dd_step = dd_step;
    control.cfg.agc_target = agc_target;
    control.cfg.modulation = scv_mod_e'(modulation);
    control.cfg.bpsk_gate = bpsk_gate;
    control.ctrl = '0;
    control.ctrl.hold = hold;
    control.ctrl.cold_start = cold_start;
    control.ctrl.eq_run = eq_run;
    control.ctrl.eq_dd = eq_dd;
    control.ctrl.eq_reseed = eq_reseed;
    control.ctrl.eq_seed = eq_seed;
    control.ctrl.warm_start = warm_start;
    control.ctrl.snapshot = snapshot;
    control.ctrl.promote = promote;
  end

  assign control.frame_locked = frame_locked;
  assign control.pilot_event  = pilot_event;
  assign control.pilot_error  = pilot_error;

  scv_pol_demux #(
      .LANES(LANES)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .in(in_if.sink),
      .out(out_if.source),
      .dd_err(dd_if.sink),
      .control(control.pol_demux)
  );

  assign out_valid = out_if.valid;
  assign out_tag = out_if.tag;
  assign out_data = out_if.data;
  assign out_flags = out_if.flags;
  assign cma_converged = control.cma_converged;
  assign eq_singular = control.eq_singular;
  assign eq_false_lock = control.eq_false_lock;
  assign tap_update = u_dut.tap_update;
  assign update_shift = u_dut.u_update.dump_shift;
  assign long_taps = u_dut.long_taps;
  assign center_tap = control.eq_center_tap;

endmodule
