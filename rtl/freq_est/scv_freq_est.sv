// Frequency estimator and derotator. The NCO derotates every lane of each block, and a fine detector
// measures the mean residual phase increment of the derotated symbols in the fourth-power (BPSK:
// square) domain. A second-order loop turns that error into the NCO frequency, whose slope over a set
// window is the Doppler-rate readout. For acquisition an FFT search of the fourth-power spectrum seeds
// the loop, with the alias chosen by the coarse estimate from the T/2 samples, and a warm start loads
// a saved state.
module scv_freq_est
  import scv_pkg::*;
  import scv_freq_pkg::*;
#(
    parameter int LANES = 65
) (
    input logic clk,
    input logic rst_n,
    scv_sym_if.sink in,
    scv_sym_if.monitor samples,
    scv_sym_if.source out,
    scv_ctrl_if.freq_est control
);

  // Input register
  logic in_valid;
  logic [TAG_W-1:0] in_tag;
  logic [POLS-1:0][LANES-1:0][IQ-1:0][SYM_W-1:0] in_data;
  scv_flags_t [POLS-1:0][LANES-1:0] in_flags;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= in.valid;
    end
  end

  always_ff @(posedge clk) begin
    in_tag   <= in.tag;
    in_flags <= in.flags;
    for (int p = 0; p < POLS; p++) begin
      for (int k = 0; k < LANES; k++) begin
        in_data[p][k] <= in.data[p][k][0];
      end
    end
  end

  // Derotator
  logic [NCO_W-1:0] nco_freq;
  logic [LANES-1:0][NCO_W-1:0] lane_phase;
  logic [POLS-1:0][LANES-1:0][IQ-1:0][SYM_W-1:0] out_data;
  logic [LANES-1:0][PHASE_W-1:0] out_phase;

  scv_freq_derotator #(
      .LANES(LANES)
  ) u_derotator (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_tag(in_tag),
      .in_data(in_data),
      .in_flags(in_flags),
      .nco_freq(nco_freq),
      .lane_phase(lane_phase),
      .out_valid(out.valid),
      .out_tag(out.tag),
      .out_data(out_data),
      .out_flags(out.flags),
      .out_phase(out_phase)
  );

  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      for (int k = 0; k < LANES; k++) begin
        out.data[p][k][0] = out_data[p][k];
        out.phase[p][k]   = out_phase[k];
      end
    end
  end

  assign out.decision = '0;

  // Fine detector
  logic error_valid;
  logic signed [ERROR_W-1:0] error;
  logic angle_valid;
  logic [POLS-1:0][LANES-1:0][POWER_ANGLE_W-1:0] power_angle;
  logic [POLS-1:0][LANES-1:0] angle_excluded;

  scv_freq_detector #(
      .LANES(LANES)
  ) u_detector (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_data(in_data),
      .in_flags(in_flags),
      .lane_phase(lane_phase),
      .modulation(control.cfg.modulation),
      .error_valid(error_valid),
      .error(error),
      .angle_valid(angle_valid),
      .power_angle(power_angle),
      .angle_excluded(angle_excluded)
  );

  // FFT search
  logic fft_load;
  logic [FREQ_W-1:0] fft_freq;

  scv_freq_fft #(
      .LANES(LANES)
  ) u_fft (
      .clk(clk),
      .rst_n(rst_n),
      .angle_valid(angle_valid),
      .power_angle(power_angle),
      .angle_excluded(angle_excluded),
      .modulation(control.cfg.modulation),
      .coarse_freq(control.coarse_freq),
      .fft_start(control.ctrl.fft_start),
      .hold(control.ctrl.hold),
      .cold_start(control.ctrl.cold_start),
      .warm_start(control.ctrl.warm_start),
      .eq_reseed(control.ctrl.eq_reseed),
      .load(fft_load),
      .load_freq(fft_freq),
      .fft_done(control.fft_done)
  );

  // Saved state
  logic signed [LOOP_W-1:0] frequency;
  logic signed [RATE_W-1:0] doppler;
  logic signed [AVERAGE_W-1:0] rate_average;
  logic warm_load;
  logic [LOOP_W-1:0] warm_frequency;
  logic [RATE_W-1:0] warm_doppler;
  logic [AVERAGE_W-1:0] warm_average;

  scv_freq_warm u_warm (
      .clk(clk),
      .rst_n(rst_n),
      .snapshot(control.ctrl.snapshot),
      .promote(control.ctrl.promote),
      .warm_start(control.ctrl.warm_start),
      .cold_start(control.ctrl.cold_start),
      .saved_age(control.ctrl.saved_age),
      .rate(control.cfg.rate),
      .frequency(frequency),
      .doppler(doppler),
      .average(rate_average),
      .warm_load(warm_load),
      .warm_frequency(warm_frequency),
      .warm_doppler(warm_doppler),
      .warm_average(warm_average)
  );

  // Loop
  scv_freq_loop u_loop (
      .clk(clk),
      .rst_n(rst_n),
      .error_valid(error_valid),
      .error(error),
      .freq_gain(control.cfg.freq_gain),
      .rate(control.cfg.rate),
      .freq_run(control.ctrl.freq_run),
      .hold(control.ctrl.hold),
      .cold_start(control.ctrl.cold_start),
      .load(fft_load),
      .load_freq(fft_freq),
      .warm_start(control.ctrl.warm_start),
      .warm_load(warm_load),
      .warm_frequency(warm_frequency),
      .warm_doppler(warm_doppler),
      .warm_average(warm_average),
      .frequency(frequency),
      .doppler(doppler),
      .rate_average(rate_average),
      .nco_freq(nco_freq),
      .freq_offset(control.freq_offset),
      .freq_locked(control.freq_locked)
  );

  // Doppler-rate readout
  scv_freq_rate u_rate (
      .clk(clk),
      .rst_n(rst_n),
      .freq_offset(control.freq_offset),
      .window(control.cfg.doppler_window),
      .freq_run(control.ctrl.freq_run),
      .hold(control.ctrl.hold),
      .freq_locked(control.freq_locked),
      .cold_start(control.ctrl.cold_start),
      .warm_start(control.ctrl.warm_start),
      .warm_load(warm_load),
      .load(fft_load),
      .doppler_rate(control.doppler_rate)
  );

  // Coarse estimate
  scv_freq_coarse #(
      .LANES(LANES)
  ) u_coarse (
      .clk(clk),
      .rst_n(rst_n),
      .sample_valid(samples.valid),
      .sample_data(samples.data),
      .sample_flags(samples.flags),
      .hold(control.ctrl.hold),
      .cold_start(control.ctrl.cold_start),
      .coarse_freq(control.coarse_freq)
  );

endmodule
