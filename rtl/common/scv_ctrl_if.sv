// Loop control and active configuration from the supervisor, status from every unit
interface scv_ctrl_if;
  import scv_pkg::*;

  // Supervisor to units
  scv_cfg_t cfg;
  scv_ctrl_t ctrl;
  scv_link_e link_state;
  logic fade;
  logic [IRQ_W-1:0] sup_event;

  // Ingest
  logic [ADC_LANES-1:0][COUNT_W-1:0] clip_count;
  logic clip_event;

  // Rate adapter
  logic power_valid;
  logic power_sat;
  logic [POWER_W-1:0] power;
  logic [15:0] agc_gain;
  logic agc_settled;

  // Timing recovery
  logic timing_locked;

  // Polarization demultiplexer
  logic cma_converged;
  logic eq_singular;
  logic eq_false_lock;
  logic [POLS-1:0][POLS-1:0][IQ-1:0][JONES_W-1:0] eq_center_tap;

  // Frequency estimator
  logic freq_locked;
  logic fft_done;
  logic [FREQ_W-1:0] freq_offset;
  logic [FREQ_W-1:0] doppler_rate;
  logic [FREQ_W-1:0] coarse_freq;

  // Frame and pilot unit
  logic frame_locked;
  logic frame_boundary;
  logic lock_lost;
  logic slip_event;
  logic [POLS-1:0] pilot_event;
  logic [POLS-1:0] pilot_error;
  logic [POLS-1:0][1:0] pilot_count;
  logic [POLS-1:0][1:0] pilot_error_count;
  logic [1:0] quadrant_x;
  logic [1:0] quadrant_y;
  logic pol_swap;

  // Monitor to demapper
  logic [POLS-1:0][15:0] noise_var;
  logic [POLS-1:0][7:0] llr_scale;

  modport supervisor(
      output cfg,
      output ctrl,
      output link_state,
      output fade,
      output sup_event,
      input power_valid,
      input power_sat,
      input power,
      input agc_settled,
      input timing_locked,
      input cma_converged,
      input eq_singular,
      input eq_false_lock,
      input freq_locked,
      input fft_done,
      input frame_locked,
      input frame_boundary,
      input lock_lost,
      input slip_event,
      input pilot_event,
      input pilot_error
  );
  modport ingest(input cfg, input ctrl, output clip_count, output clip_event);
  modport rate_adapter(
      input cfg,
      input ctrl,
      output power_valid,
      output power_sat,
      output power,
      output agc_gain,
      output agc_settled
  );
  modport timing(input cfg, input ctrl, output timing_locked);
  modport pol_demux(
      input cfg,
      input ctrl,
      input frame_locked,
      input pilot_event,
      input pilot_error,
      output cma_converged,
      output eq_singular,
      output eq_false_lock,
      output eq_center_tap
  );
  modport freq_est(
      input cfg,
      input ctrl,
      output freq_locked,
      output fft_done,
      output freq_offset,
      output doppler_rate,
      output coarse_freq
  );
  modport cpe(input cfg, input ctrl);
  modport frame_pilot(
      input cfg,
      input ctrl,
      output frame_locked,
      output frame_boundary,
      output lock_lost,
      output slip_event,
      output pilot_event,
      output pilot_error,
      output pilot_count,
      output pilot_error_count,
      output quadrant_x,
      output quadrant_y,
      output pol_swap
  );
  modport demapper(input cfg, input ctrl, input llr_scale);
  modport monitor(
      input cfg,
      input ctrl,
      input link_state,
      input fade,
      input sup_event,
      input clip_count,
      input clip_event,
      input power_valid,
      input power,
      input agc_gain,
      input freq_offset,
      input doppler_rate,
      input coarse_freq,
      input eq_center_tap,
      input frame_locked,
      input slip_event,
      input pilot_event,
      input pilot_error,
      input pilot_count,
      input pilot_error_count,
      input quadrant_x,
      input quadrant_y,
      input pol_swap,
      output noise_var,
      output llr_scale
  );
endinterface
