// Binds the checker into every scv_freq_est
bind scv_freq_est scv_freq_est_checker #(
    .LANES(LANES)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in.valid),
    .in_tag(in.tag),
    .in_flags(in.flags),
    .out_valid(out.valid),
    .out_tag(out.tag),
    .out_flags(out.flags),
    .out_phase(out.phase),
    .out_decision(out.decision),
    .freq_run(control.ctrl.freq_run),
    .hold(control.ctrl.hold),
    .cold_start(control.ctrl.cold_start),
    .load(fft_load),
    .warm_start(control.ctrl.warm_start),
    .warm_load(warm_load),
    .fft_start(control.ctrl.fft_start),
    .eq_reseed(control.ctrl.eq_reseed),
    .searching(u_fft.state != 2'd0),
    .frequency(u_loop.frequency),
    .doppler(u_loop.doppler),
    .freq_locked(control.freq_locked),
    .fft_done(control.fft_done),
    .window_count(u_coarse.window_count),
    .window_done(u_coarse.window_done),
    .angle_ready(u_coarse.post_done[CORDIC_STEPS/2+3]),
    .coarse_freq(control.coarse_freq)
);
