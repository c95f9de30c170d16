// Flat-port wrapper of scv_freq_est for the cocotb testbench
module scv_freq_est_tb
  import scv_pkg::*;
#(
    parameter int LANES = 9
) (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input logic [TAG_W-1:0] in_tag,
    input logic [POLS*LANES*IQ*SYM_W-1:0] in_data,
    input logic [POLS*LANES*FLAGS_W-1:0] in_flags,

    input logic samples_valid,
    input logic [TAG_W-1:0] samples_tag,
    input logic [POLS*LANES*2*IQ*SAMPLE_W-1:0] samples_data,
    input logic [POLS*LANES*FLAGS_W-1:0] samples_flags,

    input logic [1:0] cfg_rate,
    input logic cfg_modulation,
    input logic [3:0] cfg_freq_gain,
    input logic [4:0] cfg_doppler_window,
    input logic freq_run,
    input logic hold,
    input logic cold_start,
    input logic fft_start,
    input logic snapshot,
    input logic promote,
    input logic warm_start,
    input logic eq_reseed,
    input logic [AGE_W-1:0] saved_age,

    output logic out_valid,
    output logic [TAG_W-1:0] out_tag,
    output logic [POLS*LANES*IQ*SYM_W-1:0] out_data,
    output logic [POLS*LANES*FLAGS_W-1:0] out_flags,
    output logic [POLS*LANES*PHASE_W-1:0] out_phase,
    output logic [POLS*LANES*2-1:0] out_decision,

    output logic freq_locked,
    output logic fft_done,
    output logic [FREQ_W-1:0] freq_offset,
    output logic [FREQ_W-1:0] doppler_rate,
    output logic [FREQ_W-1:0] coarse_freq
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
  scv_sym_if #(
      .LANES(LANES),
      .SPS(2),
      .W(SAMPLE_W)
  ) sym_samples ();
  scv_ctrl_if control ();

  assign sym_in.valid = in_valid;
  assign sym_in.tag = in_tag;
  assign sym_in.data = in_data;
  assign sym_in.flags = in_flags;
  assign sym_in.phase = '0;
  assign sym_in.decision = '0;

  assign sym_samples.valid = samples_valid;
  assign sym_samples.tag = samples_tag;
  assign sym_samples.data = samples_data;
  assign sym_samples.flags = samples_flags;
  assign sym_samples.phase = '0;
  assign sym_samples.decision = '0;

  always_comb begin
    control.cfg = CFG_DEFAULT;
    control.cfg.rate = scv_rate_e'(cfg_rate);
    control.cfg.modulation = scv_mod_e'(cfg_modulation);
    control.cfg.freq_gain = cfg_freq_gain;
    control.cfg.doppler_window = cfg_doppler_window;
    control.ctrl = '0;
    control.ctrl.freq_run = freq_run;
    control.ctrl.hold = hold;
    control.ctrl.cold_start = cold_start;
    control.ctrl.fft_start = fft_start;
    control.ctrl.snapshot = snapshot;
    control.ctrl.promote = promote;
    control.ctrl.warm_start = warm_start;
    control.ctrl.eq_reseed = eq_reseed;
    control.ctrl.saved_age = saved_age;
  end

  scv_freq_est #(
      .LANES(LANES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in(sym_in.sink),
      .samples(sym_samples.monitor),
      .out(sym_out.source),
      .control(control.freq_est)
  );

  assign out_valid = sym_out.valid;
  assign out_tag = sym_out.tag;
  assign out_data = sym_out.data;
  assign out_flags = sym_out.flags;
  assign out_phase = sym_out.phase;
  assign out_decision = sym_out.decision;
  assign freq_locked = control.freq_locked;
  assign fft_done = control.fft_done;
  assign freq_offset = control.freq_offset;
  assign doppler_rate = control.doppler_rate;
  assign coarse_freq = control.coarse_freq;

endmodule
