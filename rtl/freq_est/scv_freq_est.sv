// Frequency estimator and derotator. The NCO derotates every lane of each block, and a fine detector
// measures the mean residual phase increment of the derotated symbols in the fourth-power (BPSK:
// square) domain. A second-order loop turns that error into the NCO frequency and a Doppler-rate
// register. The coarse estimate comes from the T/2 samples of timing recovery and is exported.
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
      .error(error)
  );

  // The FFT search will drive this load of the NCO frequency; until then it stays low.
  logic fft_load;
  logic [FREQ_W-1:0] fft_freq;

  assign fft_load = 1'b0;
  assign fft_freq = '0;
  assign control.fft_done = 1'b0;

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
      .nco_freq(nco_freq),
      .freq_offset(control.freq_offset),
      .doppler_rate(control.doppler_rate),
      .freq_locked(control.freq_locked)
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
