// Attach the supervisor checker
bind scv_supervisor scv_supervisor_checker #(
    .TIMEOUT_SHIFT(TIMEOUT_SHIFT),
    .MODE_DRAIN(MODE_DRAIN)
) u_supervisor_checker (
    .clk(clk),
    .rst_n(rst_n),
    .state(state),
    .timer(timer),
    .warm(warm),
    .saved_valid(saved_valid),
    .ctrl(ctrl),
    .fade(fade),
    .active(active),
    .pending(pending),
    .apply(apply),
    .commit(registers.commit),
    .frame_boundary(control.frame_boundary),
    .frame_locked(control.frame_locked),
    .eq_false_lock(control.eq_false_lock),
    .back(back),
    .output_idle(frame_tail == '0)
);
