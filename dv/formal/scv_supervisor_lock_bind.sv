// Attach the lock and rise checkers, without fairness when SCV_FREE_STATUS is set
`ifdef SCV_FREE_STATUS
`define SCV_LOCK_FAIR 1'b0
`else
`define SCV_LOCK_FAIR 1'b1
`endif

bind scv_supervisor scv_supervisor_lock_checker #(
    .FAIR(`SCV_LOCK_FAIR),
    .TIMEOUT_SHIFT(TIMEOUT_SHIFT)
) u_lock_checker (
    .clk(clk),
    .rst_n(rst_n),
    .state(state),
    .timer(timer),
    .seed(seed),
    .tries(tries),
    .warm(warm),
    .ctrl(ctrl),
    .threshold(threshold),
    .power_valid(control.power_valid),
    .power(control.power),
    .agc_settled(control.agc_settled),
    .timing_locked(control.timing_locked),
    .cma_converged(control.cma_converged),
    .eq_singular(control.eq_singular),
    .eq_false_lock(control.eq_false_lock),
    .fft_done(control.fft_done),
    .freq_locked(control.freq_locked),
    .frame_locked(control.frame_locked),
    .frame_boundary(control.frame_boundary),
    .commit(registers.commit),
    .shadow(registers.shadow),
    .committed(committed),
    .active(active),
    .pending(pending),
    .pending_cfg(pending_cfg)
);

bind scv_supervisor_los scv_supervisor_rise_checker #(
    .FAIR(`SCV_LOCK_FAIR)
) u_rise_checker (
    .clk(clk),
    .rst_n(rst_n),
    .low_seen(low_seen),
    .watch_loss(watch_loss),
    .power_low(power_low),
    .low_count(low_count),
    .low_level(low_level),
    .loss(loss),
    .back(back),
    .watch_return(watch_return),
    .power_valid(power_valid),
    .power(power),
    .los_return(los_return),
    .fade_level(fade_level),
    .fade_floor(fade_floor)
);
