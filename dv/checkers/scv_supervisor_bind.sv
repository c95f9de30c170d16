// Attach the supervisor checker
bind scv_supervisor scv_supervisor_checker u_supervisor_checker (
    .clk(clk),
    .rst_n(rst_n),
    .state(state),
    .timer(timer),
    .ctrl(ctrl),
    .fade(fade),
    .active(active),
    .pending(pending),
    .apply(apply),
    .commit(registers.commit)
);
