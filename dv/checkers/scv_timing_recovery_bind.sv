// Checker binding for scv_timing_recovery
bind scv_timing_recovery scv_timing_recovery_checker #(
    .LANES(LANES)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .block_valid(block_valid),
    .block_count(block_count),
    .fill(buffer_fill),
    .out_valid(out_valid),
    .out_tag(out_tag),
    .step(step),
    .cold_start(control.ctrl.cold_start),
    .warm_start(control.ctrl.warm_start),
    .rate_change(u_flush.rate_change),
    .tracking(u_loop.tracking),
    .timing_locked(control.timing_locked)
);
